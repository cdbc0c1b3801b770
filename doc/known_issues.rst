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
   * - ``top_budget_utilization_large``
     - 64 queued groups of mixed weights and tile sets under a budget of 48
       reach an average admitted weight of 88.5% of the budget from the first
       admission to the last (seed 1), under the 90% target. The interval
       includes the start, when weights are computed one stream per 19
       cycles. This is the first attempt at the target.
   * - ``top_continuity_heavy_large``
     - Four tile types stream at once at divisor 4 and one type fails on 40
       slots of every pattern, so that its fail queues fill and hold
       strobes. About 92% of the shift slots of every type lose their strobe
       (seed 1), against a target under 3%. Pacing is open loop: the held
       group falls behind the controller's estimate, and its packets wait at
       the shared hubs and multicast buffers in front of the other groups'
       packets. The fix at the cause (pacing from the nodes' progress) is
       not built.

Mutant survivors
----------------

Of the nineteen rows that survived their catching test at commit ``105fa93``,
two are killed by other tests and four are proved equivalent from reset by
``dv/mutants/prove.py``. Two are proposed as waivers, and eleven are still open.
Every row that is not proved is listed in ``dv/known_failures.txt`` and reported
as known by ``make mutants``. The proofs that were tried are kept in
``OPEN_LEVELS`` of the script, and the mutant chapter lists their results.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Row
     - State
   * - M17
     - Killed by ``top_stream_reset_state_small``, which reads bit 4
       (end marker sent) of the state word of every stream never opened
       since the core reset. The row still names ``stream_ctrl``, which
       never reads it, so the row is listed until it names the new test.
   * - M33
     - Killed by ``top_payload_small``. The error event register reads 1
       in the first cycle after reset, so stream control sends an error
       event for stream 0. The row still names ``governor_large``, which
       does not check egress, so the row is listed until it names the
       top-level test.
   * - M21, M26, M38, M53
     - Proved equivalent from reset (see the mutant chapter).
   * - M39
     - Proposed waiver. The fault changes ``MBIST_STATUS`` bits 7:4 from
       reset until the first MBIST start, where they read 15 instead of
       0. The MBIST chapter defines the field as the memory under test
       or last tested and gives no value before the first run, so no
       test can expect one. The change is visible at the node's register
       port, so the row is not equivalent either.
   * - M44
     - Proposed waiver. The merge lowers its ready one byte count
       earlier, which stalls the decoder one cycle in six while the
       merge writes the RAM. Words, flags and their order do not change.
       The repair path chapter gives no cycle timing for the merge, and
       the boot time stays inside its limit:
       ``fuse_reader_budget_two_large`` (seed 1) reaches repair-done
       after 9,030 cycles with the fault and 8,784 without it.
   * - M07
     - The register file's window request fields read all ones from
       reset while valid is low. The proof at ``fz_regs``, with the
       fields compared only while valid, was undecided after 300 s, so
       its reader steps at ``fz_governor_tiles``, ``fz_stream_stats``,
       ``fz_fuse_regs`` and ``fz_fuse_prog`` were not run.
   * - M20
     - A row register of the governor's weight walk, reloaded before
       use. The proof at ``fz_governor_weight`` was undecided after 300
       s, by property directed reachability and with every flop
       compared.
   * - M22
     - The weight unit's stream field reads 63 from reset while its
       valid is low. The proof at ``fz_governor`` was undecided after
       300 s, by induction with every flop compared and by property
       directed reachability.
   * - M30
     - The stream buffer's read row reads 3 from reset while no read is
       made. The proof at ``fz_stream_inject`` was undecided after 300
       s, with and without every flop compared, so the reader step at
       ``fz_stream_buffer`` was not run.
   * - M32
     - Reset value of the governor's error event stream, read only with
       the event. The proof at ``fz_governor`` did not run to an answer:
       the AIGER miter took 160 s and 4 GB to write, and the reader step
       at ``fz_stream_msg`` was not run.
   * - M34
     - Reset value of a stream's end-marker flag in the governor, loaded
       when the stream is opened. The proof at ``fz_governor`` was
       undecided after 300 s.
   * - M35
     - Reset value of a stream's MBIST flag in the governor, loaded when
       the stream is opened. The proof at ``fz_governor`` was undecided
       after 300 s.
   * - M42
     - Clear value of an encoder compare register, used only while its
       stage is valid. The proof at ``fz_lz_encoder`` with every flop
       compared was undecided after 300 s.
   * - M46
     - Reset value of the merge's next tile, reloaded in every cycle.
       The proof at ``fz_fuse_merge`` failed induction at depth 2 with
       every flop compared, and a run by property directed reachability
       had no answer within the limit.
   * - M47
     - Reset value of the merge's byte count, cleared at the merge's
       first start. The step that shows the decoder idle until its first
       start is proved (3 s). The merge step, with the decoder's valid
       held low until then, was undecided after 300 s, so the reader
       step at ``fz_lz_decoder`` was not run.
   * - M49
     - Reset value of the TAP injection path's pending abandon flag. It
       is cleared at the first ``tck`` edge after ``trst_n``, while the
       core-ready flag, reset by ``trst_n`` too, is still low. The proof
       at ``fz_tap`` with both clocks free gave a counterexample in
       which the injection register's capture differs on ``tdo``. It has
       not been analysed, and it may come from the two-clock model's
       first cycle.

Features with open parts
------------------------

Every unit of the first release is built and runs at the top level in both
builds. These parts are checked at unit level only.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - State
   * - TAP injection FIFO
     - The top-level tests do not fill the injection FIFO, because no input
       of ``fz_top`` is specified to stall the bridge. An AXI4-Stream packet
       held open after its header does not stall it, and TAP packets pass
       meanwhile. The full FIFO, its free count and the abandon of a packet
       cut by a full FIFO are checked by the unit test ``tap`` only. The drop
       count is checked at the top level with the core in reset.
   * - Encoder throughput at the top level
     - The top-level programming tests check ``PROG_ENCODE_BYTES`` but not
       ``PROG_ENCODE_CYCLES``, so the encoder's bytes per cycle are measured
       at unit level only: 1.000 in ``lz_encoder`` and 0.999 for the 3%
       session in a dry run in ``fuse_prog_large``, with the compressor
       reading signatures from a mesh stand-in.
   * - Decrease bound
     - The bound from a lowered budget target to the live budget reaching it
       is stated in the stream control chapter and the governor's share of it
       is measured in ``governor_large``. The whole bound, including the
       nodes' drain of their two data slots, is not measured at the top
       level.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - State
   * - Shift continuity, 256 identical tiles at divisor 4, under 1% lost
     - Measured by ``top_lost_strobe_large`` in ``make test``: 0 of 116,736
       shift slots lost on one short stream (12 patterns, seed 1), and by
       ``top_lost_strobe_long_large``: 0 of 194,560 over 20 patterns.
   * - Shift continuity, four tile types at 86% of link payload, under 3% lost
     - Measured by ``top_continuity_large`` in ``make test`` (four types of
       64 tiles, 4 patterns each, seed 1): at most 128 of 9,856 shift slots
       lost (1.30%) on one type, 0.65% on a second and none on the others,
       the same by the tile ports and by the node counters.
       ``top_continuity_capture_large`` with a 64-cycle capture window after
       every pattern gave the same figures. With full fail queues the target
       is missed: ``top_continuity_heavy_large`` (one type failing on 40
       slots of every pattern) loses about 92% on every type, see the failing
       tests above.
   * - Power: admitted weight at or under the budget every cycle
     - Asserted every cycle in the governor's checker during every test as
       admitted plus pausing at or under the live budget, and checked against
       the testbench model every cycle in the governor tests. The proof in
       ``make formal`` is undecided (see below).
   * - Power: 90% average utilization with 64 queued groups
     - Missed. ``top_budget_utilization_large`` in ``make test`` measured
       88.5% of a budget of 48 over 14,492 cycles from the first admission to
       the last (seed 1), read from ``WEIGHT_ACC_LO`` and ``CYCLE_LO``. The
       interval includes the start, when weights are computed one stream per
       19 cycles. Admitted plus pausing weight never exceeded the live budget
       in 1,811 register polls over that interval.
   * - Repair boot: image at most 16,384 bits, repair-done within 12,000 cycles
     - Met. ``top_target_prog_one_large`` and ``top_target_prog_two_large``
       in ``make test`` program the 3% case through MBIST, the compressor and
       the programmer and boot from the fuse model: 7,040 bits and 6,905
       cycles in one session, 7,936 bits and 8,685 cycles as 2% and 1%
       sessions (seed 1). From images the reference model writes,
       ``top_target_one_large`` and ``top_target_two_large`` gave 7,136 bits
       and 6,903 cycles, and 7,904 bits and 8,694 cycles.
   * - Diagnosis: 95% of 200 stuck-at faults logged exactly as predicted
     - Met. ``make diag`` ran all 200 listed faults on the netlist tile: 200
       of 200 were logged exactly as kyupy predicts, with no miss, and the
       fault-free netlist logged no fail entry. kyupy predicts fails for 192
       of the 200. ``diag_subset`` in ``make test`` runs 10 of them.
   * - Core clock 533 MHz
     - ``make synth`` at commit 700a86a: ``fz_cluster_tile`` meets 1.876 ns
       by 1 ps and ``fz_ctrl`` misses it by 5 ps, both by the synthesis
       tool's own layout estimate. The controller's worst path is the
       completion-timeout age subtract in the governor (``scan_age_q``), fed
       by the cycle counter. Static timing of the netlists without wire load
       gives +144 ps and +206 ps setup at the slow corner, and at least +17 ps
       hold at both corners. This is the first synthesis after the pacing and
       hub pointer paths were shortened. No layout has been run.
       ``make synth`` of ``fz_ctrl`` with the compressor and programmer, at
       commit a34985f: 181,023 cells. The synthesis tool's own layout estimate
       reports the clock met with 3 ps to spare, while the report's fan-out
       wire estimate gives -152 ps on the stream credit counters
       (``u_msg.credits_q``). Static timing without wire load gives +219.5 ps
       setup at the slow corner (the governor's ``charged_q`` sum), +920.7 ps
       at the fast one, and +21.1 ps and +14.9 ps hold. No path of the
       compressor or programmer is among the ten worst of either list, so the
       encoder's compare and priority encode were not split further. The run
       before, at commit 03e95f1, gave -173 ps on the governor's
       ``scan_age_q`` with the CRC step from ``fuse_read_data`` at +173 ps,
       which has been registered since.
       The governor's age subtract has since been split into 16-bit halves
       over two stages and the compare into halves over two more, and the
       governor gained the decrease, resume and aging logic. A ``make synth``
       of ``fz_ctrl`` with those changes was killed by the operating system
       for lack of memory after 27 minutes on a shared machine, so the
       controller has no synthesis figure after them.
       ``make synth`` of the cluster tile at commit d69dfa4, the first with
       the MBIST engine and redundancy analysis: ``fz_cluster_tile`` meets
       1.876 ns with 2 ps to spare by the synthesis tool's own layout estimate
       (77,149 cells, 18,177 of them registers). The worst path runs from a
       router input's unicast read pointer to a tile link credit, and no
       MBIST or redundancy analysis path is among the worst paths, so none
       was pipelined further. The cover logic is about 17% of the tile's
       gates. Static timing of the netlist without wire load gives +119 ps
       setup and +21 ps hold at the slow corner, and +412 ps setup and +17 ps
       hold at the fast corner. No layout has been run.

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
   * - ``lint_verilator_large``
     - In the last full ``make lint`` on this branch the check was killed by
       the host (signal 9) while the machine was out of memory. The same
       Verilator command, run alone on the final RTL, passed with no warning,
       and the other seven lint checks passed.
   * - ``make formal``
     - Outside CI. The redundancy analysis proof (``fz_ra``, bounded depth
       14) had not decided its last step when it was last run. Steps 0 to 12
       passed, which covers every trace of up to four fails, and the run was cut
       off after 40 minutes with the assertions of step 13 undecided, so five
       fails are not yet shown.
       The same property is asserted in simulation by the MBIST checker. The router proof passes at a bound of 8 cycles, which is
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
     - Not built yet. It needs every testbench to pass under Verilator, which
       is not shown yet (see the next row).
   * - Tests under Verilator
     - Every manifest except ``diag_subset`` now says ``verilator: yes``, and
       no manifest builds with warnings made non-fatal. The last run was made
       on a machine loaded far beyond its cores. These passed on every seed of
       their manifests: ``regs_large``, ``regs_small``, ``stream_ctrl``,
       ``resp_sink``, ``governor_large``, ``lz_decoder``, ``lz_roundtrip``,
       the five primitive tests and the 24 ``fuse_reader_*`` manifests. The
       top-level model of the small build had not finished its build after
       55 minutes and was stopped. The other unit manifests, the top-level
       manifests of both builds and ``mesh_large`` were not run under
       Verilator after these changes, and ``mesh_large`` was not built there
       at all. Earlier runs passed ``governor_small``, ``top_boot_small`` and
       ``top_multicast_small``.
   * - ``make model``
     - Outside CI. The mesh flow-control model found no error in 702,889
       states in 256 s on a loaded machine, close to the 300 s cut-off that
       ``make model`` applies. The stream protocol model found no error in
       443,856 states in 21 s. Its liveness properties were not shown to fail
       by a planted fault, and it leaves out time, MBIST on two nodes and
       events (see its chapter).
   * - ``make pnr``
     - Not run on any block. The equivalence step is not written.
   * - ``lz_roundtrip``
     - Fails in this tree because the LZ encoder (``fz_lz_encoder``) is not
       in it yet, and is listed in ``dv/known_failures.txt``. Run against the
       encoder it passed on seeds 1 and 2, 3,000 messages each.
   * - ``fz_lz_roundtrip`` proof
     - Outside CI. Not yet decided at its 44-step depth, see the formal
       proofs chapter.
   * - ``diag_subset`` under Verilator
     - Not run. Its manifest says ``verilator: no``. A Verilator build of the
       small build with the gate netlist in all 16 tiles had not finished
       elaborating after 27 minutes on a heavily loaded machine and was
       stopped.

Weaknesses found by reasoning
-----------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Unit
     - Weakness
   * - Fuse programmer
     - A core reset cuts a pulse in flight short. On a bit of the session
       length this can leave a wrong length that the next walk follows.
   * - Repair compressor
     - A tile that never answers its signature reads, or answers with another
       tile's coordinates, holds the session busy until a core reset. There is
       no read timeout.
   * - Repair compressor
     - ``PROG_TOKEN_BITS`` stops at 0xffff because the compressor's summary
       port is 16 bits wide. Such a session does not fit the array anyway.
   * - Fuse programmer
     - Token words are programmed as the encoder produces them, so the
       encoder waits for every word's pulses and ``PROG_ENCODE_CYCLES`` of a
       programmed session includes those waits. Only a dry run measures the
       encoder alone.
   * - Fuse programmer
     - When the length of a session cannot be programmed (a weak or stuck bit
       in header bits 11:1), the session is cut off like one lost to a power
       failure. ``length_lost`` is set and appends are refused.
   * - Fuse programmer
     - ``FUSE_RETRY_LIMIT`` counts verify rounds per word, not pulses per
       bit.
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
     - Register packets wait for egress room in a 16-word queue. When reads
       that wait fill it, the next register packet waits at ingress and holds
       the stream data behind it on the same port.
   * - Port bridge
     - The read timeout gives back the room of every outstanding read at once,
       also of reads that are only slow. Their data then needs free egress
       room and is dropped without a count when there is none. That drop is
       checked by an assertion, and no test reaches it.
   * - TAP
     - A start while an access is busy is ignored without a trace in the
       captured status.
   * - TAP
     - The TAP sees the end of a core reset four to five ``tck`` cycles late,
       so an access started in that window ends with the error bit.
   * - TAP
     - At the top level the crossing latency of a TAP access cannot be seen,
       so the test of APB and TAP on one register checks that both racing
       writes complete without an error, that the register ends with one of
       the two values, and that the winner changes once over the sweep of
       APB start times. That APB goes first when both reach the register file
       in the same cycle is checked by the unit tests ``regs_large`` and
       ``regs_small``.
   * - TAP
     - The top-level tests do not reset the core while an injected packet is
       open, so the discarding bit after ``rst_n`` is checked by the unit test
       only.
   * - TAP
     - The unit test cannot reach the case where a request crosses into the
       core while a ``trst_n`` is still being synchronized there. A mutant
       that removes that guard passed the test.
   * - Port bridge and response sink
     - Only reads reserve egress room. A write acknowledge that meets a full
       egress buffer is dropped and counted, as the specification states.
   * - Test node
     - Two markers in a row inside a stream still pass the single control slot
       one after the other, so the data packets behind them wait. A pause and
       resume pair loses no strobe because those cycles belong to the pause,
       but any other pair of markers inside a stream (an unknown kind, or a
       resume outside a pause) can still cost strobes at small divisors.
   * - Test node
     - A setup marker closes an open capture handshake. An acknowledge that
       arrives after the next stream's setup marker, while that stream's
       first request is high, would be taken for it.
   * - Test node
     - ``CAPTURE_PERIOD`` resets to 1 (2 cycles), so a window must be one
       cycle longer than the acknowledge path to capture in every pattern
       from reset. The top-level shared-hub cases use 10-cycle windows and
       the tile model answers in 9 cycles, so by the capture rule a window
       captures only when the phase falls in its first cycle, and the others
       count a capture error. Those cases do not read the capture error
       counts.
   * - Test node
     - The done response of an aborted MBIST stream waits for the engine's
       done pulse. An engine that never answers an abort holds its stream
       until a node reset.
   * - Test node
     - The MBIST pause, resume and abort paths were run against engine
       outputs forced by the node testbench, because the engine in place
       never pauses. They have not run against the real engine.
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
   * - Top-level testbench
     - The tile port table of the interface specification gives
       ``mem_rdata`` the cycle after ``mem_read``, while the MBIST chapter
       samples it at the end of the second cycle after the read. The SRAM
       model follows the MBIST chapter.
   * - Top-level testbench
     - The boot tests check every tile's repair chain against the model's
       merge, but not ``STATUS.boot_bad_session``, ``STATUS.boot_truncated``,
       ``MERGE_FLAGS`` or the reader's registers, whose fields are not yet in
       the register chapter.
   * - Top-level testbench
     - The repair boot figure is counted from the reset pin's release to the
       repair-done interrupt, one cycle longer than to ``STATUS.repair_done``.
   * - Top-level testbench
     - The simulator reported an internal fault of its own in
       ``top_program_small``, ``top_prog_faults_small`` and
       ``top_mbist_large`` and started the run again in a plainer form, which
       doubles its time. The cause was not found.
   * - Top-level testbench
     - The SRAM model keeps its contents and faults through a core reset and
       the MBIST cases never read a word before writing it, so the memory
       contents after power-up are not exercised.
   * - Bound checkers
     - Assertions about outputs during reset are checked from the second clock
       edge of a reset, because a simulation that starts with the reset
       already low gives the flops no reset event before the first edge.
   * - Fuse reader
     - A stream that passes the CRC but is malformed is decoded without a
       flag. A byte before the session start reads as zero, a match is cut at
       the session's byte count and missing token bits read as zero. The
       encoder never writes such a stream, so only a CRC collision reaches
       this.
   * - Fuse reader
     - The decoder takes one token a cycle, so a literal gives one byte. A
       tile with many literals decodes slower than the distributor sends it.
       In the 3% case the 32-word FIFO and the zero-filled tiles between
       repaired ones keep the distributor fed, as the measured boot shows. An
       image where every tile is repaired heavily would be paced by the
       decoder.
   * - Fuse reader
     - A session that is neither the first to hold a tile nor the last is
       merged at two cycles a record, because the merge RAM has one port.
   * - Fuse reader
     - The large build's 4,096 x 40 merge RAM maps to four 2,048 x 39 macros,
       two banks of two slices, and uses 40 of every 78 bits. The small
       build's 256 x 40 RAM uses two 256 x 32 macros.
   * - Fuse reader
     - The reader ignores tile mask bits above the build's last tile, while
       the reference model would decode 80 bytes for each. The encoder never
       sets them.
   * - Diagnosis runs
     - kyupy's schedule gives the faulty core one idle cycle between strobes
       and on each side of the capture, while the tile sees three idle cycles
       between strobes at divisor 4 and about 90 in the window. A fault that
       changes the cells again in every idle cycle, such as one that makes
       the chains shift at every clock, is predicted wrongly and counts as a
       miss.
   * - Diagnosis runs
     - Under ``FZ_TILE_NETLIST`` every tile of the build runs the netlist, not
       only tile (2, 1), because the tile model does not know its position.
       Only tile (2, 1) has a stream and a fault.
   * - Diagnosis runs
     - The faults sit on the generic gates of the last synthesis stage before
       mapping, not on the ASAP7 netlist of ``make synth``, because kyupy has
       no cell table for ASAP7. Faults inside mapped cells and on the clock
       net are not in the list.
   * - Diagnosis runs
     - A fault is forced from the start of its stream to the next reset, so a
       fault that would act during reset is not modeled.
   * - Diagnosis runs
     - kyupy runs without Numba, in plain Python. The fault simulation of the
       ``diag_subset`` case runs before ``make test`` and took 729 s on a
       heavily loaded machine, whatever the number of faults, because its
       cost is per simulated cycle.
   * - Diagnosis runs
     - The report gives an error found during a boot to the stream before
       it, because the runner splits the log at the start of each stream.
   * - Top-level testbench
     - The budget polls of ``WATCH_BUDGET`` take one sample about every 12
       cycles, so the per-cycle invariant rests on the governor's checker.
       The polls only back it up through the APB port.
   * - Top-level testbench
     - In ``top_budget_utilization_large`` the tiles only count strobes,
       because the reference model does not predict the admission order of
       overlapping groups, and with it the order of streams at a shared tile.
       The stream window is checked for every group instead.
   * - Top-level testbench
     - The lost-strobe count at the tile ports counts a pause as lost slots,
       so the paused streams of ``top_budget_pause_large`` are checked by the
       node counters only (no lost strobe), and the port figure is kept for
       the unpaused stream.
   * - Top-level testbench
     - The whole bound from a lower target to the live budget taking it is
       not measured at the top level. The budget polls print the cycles from
       the write to the paused event.
