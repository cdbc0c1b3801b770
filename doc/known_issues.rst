Known issues
============

This list holds every failing test, missed or unmeasured target, feature not
yet built and weakness found by reasoning. Each entry gives its reason. A
failing test listed here is also named in ``dv/known_failures.txt``, so it is
run and reported by ``make test`` without failing the run.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - none known
     - ``governor_small``, ``governor_large``, ``stream_ctrl``, ``resp_sink``
       and ``governor_props_small`` passed on every seed after the pause and
       aging changes. Of the top-level tests, ``top_boot_small`` (seeds 1
       and 2) and ``top_credit_hold_small`` (seed 1) passed. The others were
       cut off by their 300 s and 900 s limits while still making progress on
       a machine with a load average near 130 on 8 cores, so they are
       neither passed nor known to fail after these changes.

Mutant survivors
----------------

Eight rows of the mutant table survive their catching test and are neither
killed nor proved equivalent. They are listed in ``dv/known_failures.txt`` and
reported as known by ``make mutants``. Each changes a reset value or a field
that is read only while its valid signal is high, and the proof from reset at
the module's own ports fails on exactly that field or did not finish.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Row
     - Reason
   * - M07
     - The register file's window request fields read all ones from reset
       until the first window access, while valid is low.
   * - M15
     - The response sink's statistics counts read all ones from reset until
       the first response. They are defined only with their pulse.
   * - M17
     - An end-marker flag differs only for a stream that was never opened. The
       proof at ``fz_stream_ctrl`` was not run.
   * - M20
     - A row register of the governor's weight walk is reloaded before use. The
       proof from reset did not finish.
   * - M21
     - The router's output VC differs only while the output is not valid. The
       proof at ``fz_router`` did not finish.
   * - M22
     - The weight unit shows stream 63 from reset while its valid is low.
   * - M26
     - A flag of the port bridge's merge is reloaded at every head. The proof
       did not finish.
   * - M30
     - The stream buffer's read row reads 3 from reset while no read is made.

Features not built yet
----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - State
   * - TAP
     - BYPASS, IDCODE, register access and packet injection are not built.
       ``tdo`` and ``tdo_en`` are held low and the TAP side of the port bridge
       and register file is idle.
   * - MBIST engine, redundancy analysis, signature and chain read-back
     - Not built. An MBIST setup marker runs as a stream without records and
       ends with a done response of zero counts. The SRAM test port is idle and
       the signature registers read 0.
   * - Repair compressor, fuse programmer, fuse reader and decompressor
     - Not built. The fuse ports are idle and the repair distributor loads
       every tile with zeros, which is the specified boot from a blank array.
       The register window at 0x0400 answers every access with ``pslverr``.
   * - Pause, resume, two-phase budget decrease and aging
     - Built in the governor and stream control and tested at unit level
       (``governor_small``, ``governor_large``, ``stream_ctrl``). What a node
       does with pause and resume markers is the node's part. No top-level
       test of a budget decrease was run with these units.
   * - Harvested tiles
     - The harvested bit is stored in the node and in the tile table and is
       used in the stream weight, but a harvested node still shifts, captures
       and logs.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - State
   * - Shift continuity, 256 identical tiles at divisor 4, under 1% lost
     - Measured by ``top_lost_strobe_large`` in ``make test``: 0 of 116,736
       shift slots lost on one short stream (12 patterns, seed 1).
   * - Shift continuity, four tile types at 86% of link payload, under 3% lost
     - Not measured. The test is not built.
   * - Power: admitted weight at or under the budget every cycle
     - Asserted every cycle in the governor's checker during every test as
       admitted plus pausing at or under the live budget, and checked against
       the testbench model every cycle in the governor tests. The proof in
       ``make formal`` is undecided (see below).
   * - Power: 90% average utilization with 64 queued groups
     - Not measured.
   * - Repair boot: image at most 16,384 bits, repair-done within 12,000 cycles
     - Not measured for the 3% case, because the fuse path is not built. A
       blank-array boot of the large build reached repair-done at cycle 6,691
       in ``top_boot_large``.
   * - Diagnosis: 95% of 200 stuck-at faults logged exactly as predicted
     - Not measured. The tile netlist and the fault simulation are not set
       up.
   * - Core clock 533 MHz
     - ``make synth`` at commit 700a86a: ``fz_cluster_tile`` meets 1.876 ns
       by 1 ps and ``fz_ctrl`` misses it by 5 ps, both by the synthesis
       tool's own layout estimate. The controller's worst path is the
       completion-timeout age subtract in the governor (``scan_age_q``), fed
       by the cycle counter. Static timing of the netlists without wire load
       gives +144 ps and +206 ps setup at the slow corner, and at least +17 ps
       hold at both corners. This is the first synthesis after the pacing and
       hub pointer paths were shortened. No layout has been run. The age
       subtract has since been split into 16-bit halves over two stages and
       the compare into halves over two more, and the governor gained the
       decrease, resume and aging logic. ``make synth`` of ``fz_ctrl`` was
       run on that design and was killed by the operating system for lack
       of memory after 27 minutes on a shared machine, so the controller has
       no synthesis figure after these changes. The paths to watch are the
       resume decision (age-order pick of the oldest paused stream, then the
       totals) and the admission check, which now adds the pausing total.

Checks that do not pass yet
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - State
   * - ``make formal``
     - Outside CI. The router proof passes at a bound of 8 cycles, which is
       too short to show a credit overrun on a 4-flit VC, and it replaces the
       clock gates with a pass-through. The governor properties now cover the two-phase
       decrease (admitted plus pausing at or under the live budget, both
       totals equal to the sums over the stream states). Their bounded check
       (``fz_governor_budget_bmc``, depth 8) proved steps 0 to 3 and was
       stopped after 25 minutes in step 4 on a machine loaded far beyond its
       cores, so the invariant is shown for the first 4 cycles from reset
       only. The induction (``fz_governor_budget``) was not run after the
       change; it was undecided after 15 minutes before it. The 2 x 2 mesh delivery
       proof reached 8 cycles of its 30-cycle bound. The stream buffer proof is
       not written, and the mesh properties have no simulation twin yet.
   * - ``make coverage``
     - Not built yet. The top-level testbench builds and runs under Verilator
       (``top_boot_small`` and ``top_multicast_small`` were run on two seeds).
       The register file and stream control testbenches build under Verilator
       only with their warnings made non-fatal, for the reasons written in
       their manifests. ``governor_small`` and ``resp_sink`` build
       under Verilator without waivers and passed on all five seeds there;
       ``stream_ctrl`` passed on all five seeds with its waiver. The large-build top tests and ``mesh_large`` were not
       run under Verilator.
   * - ``make model``
     - Outside CI. The mesh flow-control model found no error in 702,889
       states in 256 s on a loaded machine, close to the 300 s cut-off that
       ``make model`` applies. The stream protocol model found no error in
       443,856 states in 21 s. Its liveness properties were not shown to fail
       by a planted fault, and it leaves out time, MBIST on two nodes and
       events (see its chapter).
   * - ``make pnr``
     - Not run on any block. The equivalence step is not written.

Weaknesses found by reasoning
-----------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Unit
     - Weakness
   * - Stream control
     - Pacing is open loop. A node held by a full fail queue or by capture
       errors falls behind the controller's estimate, and its next packet then
       waits at the hub's multicast input, where it can delay another stream's
       packets on that hub.
   * - Stream control
     - At divisor 2 a packet arrives about one packet time (19 cycles) before
       it is needed. A packet that waits on the injection link behind more than
       about one other packet arrives late, and the node loses strobes. The
       smallest margin seen in ``stream_ctrl`` was 6 cycles.
   * - Stream control
     - The consumption estimate starts when a data packet is picked for
       injection, not when its head leaves on the link, so a first packet that
       waits longer than later ones makes the later ones early by the
       difference.
   * - Stream control
     - Releasing a stream in error by writing its state word gives its tokens
       back while nodes it reached may still run until the abort marker
       arrives. The write is meant for a tile table that names a tile the
       stream never reached.
   * - Stream control
     - At most 15 rejected events of one stream wait for egress. An OPEN
       rejected while 15 wait is counted in ``ERR_BAD_COMMAND`` only, as the
       specification states.
   * - Governor
     - A resume waits until the stream's paused event has left egress, so a
       tester that holds egress ``TREADY`` low keeps paused streams paused,
       and with them every queued stream.
   * - Governor
     - The weight queue refuses a push in the first cycle after reset. An OPEN
       cannot reach the governor that early through stream control, and the
       governor's checker now asserts that the queue takes every OPEN.
   * - Governor
     - The choice of the next stream to pause uses the totals of the previous
       cycle. A stream released in the cycle of a choice is not seen, so one
       stream more than needed can be paused. It is resumed once the decrease
       is over.
   * - Governor
     - A stream in error holds its weight until its tiles answer the abort, so
       a decrease that needs that weight has no bound other than the
       completion timeout and the abort answers.
   * - Governor
     - The age order is a 64 x 64 flop matrix and each stream has a 32-bit
       paused-cycle counter, about 6,100 flops for the decrease, resume and
       statistics together.
   * - Governor
     - ``fz_governor.sv`` is about 750 lines, of which about 200 are
       declarations, at the limit of the file-size rule.
   * - Port bridge
     - When the AXI4-Stream and TAP paths report the same error cause in one
       cycle, the TAP event is counted a cycle late, and a second TAP event of
       that cause in the next cycle is lost.
   * - Port bridge
     - A read whose response never returns keeps its egress reservation until
       reset.
   * - Port bridge
     - A read that waits for egress room holds every ingress packet behind
       it, stream data included.
   * - Port bridge and response sink
     - Only reads reserve egress room. A write acknowledge that meets a full
       egress buffer is dropped and counted, as the specification states.
   * - Test node
     - Two markers in a row inside a stream pass the single control slot one
       after the other, so the data packets behind them wait. At divisor 3
       this cost one lost strobe in ``node``.
   * - Test node
     - With closely spaced capture windows, a late acknowledge from one window
       can be taken for the next window's request.
   * - Test node
     - The capture period resets to 0, which keeps the window-relative offset
       of earlier releases. Skewed tiles can capture together until software
       writes ``CAPTURE_PERIOD``.
   * - Test node
     - The capture phase assumes every node leaves reset in the same cycle, as
       the single reset synchronizer in ``fz_top`` gives. Nothing checks it.
   * - Router
     - Timing at 533 MHz is checked only inside the cluster tile's synthesis.
       Stage 1 computes its request flags from registered state in the same
       cycle, and the credit to the upstream router is combinational from the
       grant.
   * - Router
     - A hub that holds its multicast input stalls the whole multicast tree
       behind it, as ``router_mcast_stall`` shows.
   * - Router
     - Flit order within a packet is checked by the scoreboard and the proof,
       not by a concurrent assertion.
   * - Bound checkers
     - Assertions about outputs during reset are checked from the second clock
       edge of a reset, because a simulation that starts with the reset
       already low gives the flops no reset event before the first edge.
