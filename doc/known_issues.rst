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
   * - none
     - Every test of ``make test`` passed in the last full run.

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
   * - MBIST at the top level
     - The engine, redundancy analysis, signature and chain read-back are built
       and tested at unit level (``mbist``). The shifter does not yet pass the
       setup, pause, resume and abort markers of an MBIST stream to the engine,
       so an MBIST stream still ends with zero counts and the engine never
       starts in the top-level tests. The tile model has no SRAMs behind the
       test port yet, and the register header does not list the MBIST
       registers.
   * - Repair compressor, fuse programmer, fuse reader and decompressor
     - Not built. The fuse ports are idle and the repair distributor loads
       every tile with zeros, which is the specified boot from a blank array.
       The register window at 0x0400 answers every access with ``pslverr``.
   * - Pause, resume, two-phase budget decrease and aging
     - Not built. Lowering ``BUDGET`` below the charged total stops admission
       until streams finish. Pause and resume markers are consumed by the
       nodes without effect, ``PAUSING_WEIGHT`` and the paused-cycle
       statistic read 0.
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
     - Asserted every cycle in the governor's checker during every test. The
       proof in ``make formal`` is undecided (see below).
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
     - ``make synth`` of the cluster tile at commit d69dfa4, the first with
       the MBIST engine and redundancy analysis: ``fz_cluster_tile`` meets
       1.876 ns with 2 ps to spare by the synthesis tool's own layout estimate
       (77,149 cells, 18,177 of them registers). The worst path runs from a
       router input's unicast read pointer to a tile link credit, and no
       MBIST or redundancy analysis path is among the worst paths, so none
       was pipelined further. The cover logic is about 17% of the tile's
       gates. Static timing of the netlist without wire load gives +119 ps
       setup and +21 ps hold at the slow corner, and +412 ps setup and +17 ps
       hold at the fast corner. ``fz_ctrl`` was not synthesized again and its last figure, at
       commit 700a86a, misses 1.876 ns by 5 ps (the completion-timeout age
       subtract in the governor). No layout has been run.

MBIST weaknesses
----------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Effect
   * - A repair load arrives during an MBIST run
     - The chain changes after the read-back, so redundancy analysis still
       counts the spares it read and the memories apply repairs it did not
       see. Nothing detects this. Load repairs before or after a run.
   * - Core reset during the read-back
     - The chain is left rotated by the bits shifted so far. The repair boot
       after every core reset reloads it.
   * - Read-back path
     - ``repair_si`` is driven from ``repair_so`` through one multiplexer in
       the node during the read-back, a path from the tile's last chain flop
       back into its first. It must be timed as a tile-to-tile path.
   * - Clock gate while paused
     - ``mbist_busy`` stays high while the engine is paused, so the node clock
       keeps running until the resume or abort.
   * - Verilator build time
     - The ``mbist`` testbench takes about 13 minutes to build under Verilator
       on a loaded machine, almost all in the C++ compile.

Checks that do not pass yet
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - State
   * - ``make formal``
     - Outside CI. The redundancy analysis proof (``fz_ra``, bounded depth
       14) had not decided its last step when it was last run. Steps 0 to 12
       passed, which covers every trace of up to four fails, and the run was cut
       off after 40 minutes with the assertions of step 13 undecided, so five
       fails are not yet shown.
       The same property is asserted in simulation by the MBIST checker. The router proof passes at a bound of 8 cycles, which is
       too short to show a credit overrun on a 4-flit VC, and it replaces the
       clock gates with a pass-through. The governor budget induction is undecided after 15
       minutes, and the bounded check reached 7 steps. The 2 x 2 mesh delivery
       proof reached 8 cycles of its 30-cycle bound. The stream buffer proof is
       not written, and the mesh properties have no simulation twin yet.
   * - ``make coverage``
     - Not built yet. The top-level testbench builds and runs under Verilator
       (``top_boot_small`` and ``top_multicast_small`` were run on two seeds).
       The register file and stream control testbenches build under Verilator
       only with their warnings made non-fatal, for the reasons written in
       their manifests. The large-build top tests and ``mesh_large`` were not
       run under Verilator.
   * - ``make model``
     - Outside CI. The mesh flow-control model found no error in 702,889
       states in 256 s on a loaded machine, close to the 300 s cut-off that
       ``make model`` applies.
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
     - Several rejected OPENs of one stream that wait for egress together
       produce a single rejected event.
   * - Stream control
     - The ADMITTED event can leave on egress before the setup marker has left
       on the link.
   * - Governor
     - The harvested bit is read when a stream's weight is computed, not
       again later.
   * - Governor
     - The weight queue refuses a push in the first cycle after reset. An OPEN
       cannot reach the governor that early through the port bridge, but
       nothing checks it.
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
