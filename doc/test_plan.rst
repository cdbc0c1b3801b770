Test plan
=========

Every test is a testbench with a manifest (``dv/<area>/<name>.test``) that
names its top module, its file list, its build and its fixed seeds. ``make
test`` runs every manifest on every seed and also runs the reference model's
own tests (``dv/model/test_*.py``). A run passes only when the simulator exits
without an error and the testbench prints ``RESULT: PASS``. Each testbench has
a cycle watchdog, and its expected values come from a model written from this
specification, never from the unit under test.

Unit tests
----------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Tests
     - What they show
   * - ``fz_fifo``, ``fz_async_fifo``, ``fz_rr_arb``, ``fz_ram_sp``, ``fz_clock_reset``
     - Primitives against queue and pointer models, resets of either clock
       domain, arbiter fairness, RAM read latency, synchronizers, all from a
       random start state.
   * - ``port_bridge_large``, ``port_bridge_small``
     - Every malformed packet kind, back-to-back packets at one word per
       cycle, TLAST early and late, TAP merge and abandon, read reservation
       under egress backpressure, message packing, reset in mid-packet and an
       access in the first cycle after reset.
   * - ``regs_large``, ``regs_small``
     - Access type and reset value of every register, ``pslverr`` cases,
       window forwarding with a stretched ``pready``, APB against TAP in one
       cycle, counters and their high-word latch.
   * - ``stream_ctrl``
     - Credits, pacing against the slot rule, one word per cycle into and out
       of the stream buffer, holds without credit, data for a closed stream,
       the abort marker after a timeout (S2) and a slow and a fast stream on
       one hub (S3).
   * - ``governor_small``, ``governor_large``, ``governor_props_small``
     - Admission order, weight fit, disjoint tile sets, release on done, the
       completion timeout and the hold after it (S2), admission held until
       repair-done and a stream opened in the first cycle after reset (R9),
       and the budget properties of ``make formal`` as assertions.
   * - ``resp_sink``
     - Egress drops when the buffer is full, reserved read data, internal
       consumers.
   * - ``router_*``
     - Random traffic on every VC with downstream backpressure, order within
       each packet, multicast trees over every rectangle on 2 x 2 and 4 x 4
       meshes, back-to-back 8-flit multicast packets at one flit per cycle
       (R1), one flit per cycle on one VC (R4), a packet that takes the
       escape VC and returns to the adaptive VC at the next hop, reset in
       mid-traffic and destinations beyond the mesh edge.
   * - ``hub_large``, ``hub_small``
     - Delivery to exactly the addressed or matching nodes, order per VC,
       packet-atomic response merge, 512 multicast flits in 512 cycles (R1),
       reset in mid-traffic.
   * - ``mesh_large``, ``mesh_small``
     - Multicast and unicast delivery from the controller's port to every
       node port of both builds, with node stand-ins.
   * - ``node``
     - Double buffering at every divisor, slot and window timing, staggered
       capture at the global phase (S5), timeouts, masks, the fail log limit
       and queue holds, done counts, registers, repair loads in every arrival
       order, reset in mid-stream.
   * - ``tile_model``
     - The testbench tile model's arithmetic against plain operators, its
       clock controller and its repair chain.

Top-level tests
---------------

The top-level testbench replays case files written by the reference model and
checks egress packets, the scan-in byte at every strobe of every tile, capture
requests, repair chains and register values against it.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Tests
     - What they show
   * - ``top_boot_small``, ``top_boot_large``
     - Boot from a blank fuse array to repair-done, tile types in the tile
       table, zero repair chains.
   * - ``top_multicast_small``, ``top_multicast_large``, ``top_payload_*``
     - Multicast scan streams over rectangles and tile types, a one-tile
       stream, payload words of every class pattern.
   * - ``top_concurrent_small``
     - Streams with disjoint tile sets at once, an overlapping stream that
       waits.
   * - ``top_errors_small``, ``top_credit_hold_small``
     - Malformed ingress packets, a packet without credit, data for a stream
       that is not open.
   * - ``top_backpressure_small``
     - Egress held during fail logging and register reads (R11).
   * - ``top_reset_small``, ``top_random_state_small``
     - A stream opened in the first cycle after reset (R9), a core reset in
       mid-traffic with an access in the first cycle after it, and a random
       start state of every flop.
   * - ``top_lost_strobe_large``
     - Lost strobes of one stream over all 256 tiles at divisor 4.
   * - ``top_shared_hub_large``, ``top_shared_hub_variant_large``
     - A slow and a fast stream whose tiles share hubs (S3).
   * - ``diag_subset``
     - Ten stuck-at faults of the diagnosis list (every twentieth) on the
       netlist core of tile (2, 1), one boot and stream each, with fail logs
       checked against kyupy's prediction.

Diagnosis runs
--------------

``make diag`` runs outside CI. It synthesizes the tile model's core to a gate
netlist, predicts the fail log of each of the 200 listed stuck-at faults with
kyupy, and runs the small build with the fault-free netlist and with each
fault, one boot and stream per fault. A fault counts as an exact match when the fail entries that leave
egress are exactly the predicted ones, in order, and the run passes every
other check of its case. The target is at least 95% of the 200. Every miss is
listed with its fault and the cells in which the log and the prediction
differ. ``doc/tile_model.rst`` describes the netlist, the fault list and the
prediction.

Cases not built yet
-------------------

These cases wait for their units. Each is specified in the interface
specification or the design review.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Case
     - Expected
   * - Four tile types at quarter rate
     - Under 3% of shift slots lose their strobe at 86% of link payload.
   * - Budget lowered mid-pattern (R3, R6)
     - The invariant holds every cycle, the stream pauses and resumes, and the
       live budget reaches the target within the specified bound.
   * - Pause with a finished or harvested tile (S1)
     - The stream becomes paused on the answers of the running tiles.
   * - Harvested tile inside a multicast rectangle
     - The node consumes the packets, sends its done response and never
       shifts or logs.
   * - Fuse session with a corrupted token stream (S4)
     - The session is excluded and flagged before any tile is loaded.
   * - Two-session boot at 3% repaired (R2, S6)
     - Image at most 16,384 bits, repair-done within 12,000 cycles.
   * - Later session exceeding spares on a repaired memory (R10)
     - The memory is flagged only when no cover exists with the free spares.
   * - Back-references of distance 1 to 3 in a four-byte copy
     - The decoder replicates the pattern within the word.

Cover points
------------

The coverage target, when it is built, counts these points in the top-level
and unit tests: every packet class at ingress and egress, every ingress error
cause, every response subtype, every divisor from 2 to 16, both record
formats, a lost strobe, a fail queue hold, a fail log overflow, a capture
timeout, every repair packet arrival order, a packet held without credit, an
egress drop, an OPEN rejected, a completion timeout, and a reset in
mid-packet on each port.
