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
   * - ``top_continuity_heavy_large``
     - Four tile types stream at once at divisor 4 and one type fails on 40
       slots of every pattern, so that its fail queues fill and hold
       strobes. About 92% of the shift slots of every type lose their strobe
       (seed 1), against a target under 3%. The target is missed after two
       attempts. Pacing is open loop: the held group falls behind the
       controller's estimate, and its packets wait at the shared hubs and
       multicast buffers in front of the other groups' packets. The second
       attempt closed the loop with lag reports from the nodes, which
       delayed each stream's pacing model by the largest lag reported for
       it. It lost 92.9% of the held type's slots and 89.1% of each other
       type's, and 93.4% and 91.0% once the faults of its design review were
       fixed (see the design review, closed-loop pacing). The held group's
       fail entries fill the response network within a few tens of cycles,
       the lag reports travel on the same network, and the first report
       reached pacing about 400 cycles after the streams started, when the
       held stream's first eight packets had already left. The loop also
       cost strobes where open-loop pacing lost none: in
       ``top_budget_aged_small`` the untroubled nodes of a stream with a few
       failing tiles lost 7 to 16 slots each while the stream was delayed
       for its most held node. The loop was therefore not kept. Meeting the
       target needs a change beyond pacing, such as response arbitration in
       the routers that gives every hub a fair share of the sink, or room in
       the hubs for a held group's packets.
   * - ``top_budget_decrease_large``
     - The first of six decreases took 890 cycles (916 before the register
       file and governor timing changes) from the write of
       ``BUDGET`` to the budget-reached interrupt, against the stream control
       chapter's bound of 567 for the divisor-16 stream pausing alone (64
       tiles, seed 1). The write falls while the 96-tile groups of another
       stream log two rounds of fail entries (about 576 response flits), and
       the paused responses wait behind them on the response VC and at the
       response sink. The bound counts one cycle per paused response and no
       other response traffic. The same case without fail entries
       (``top_budget_decrease_quiet_large``) stays within the bound at every
       decrease.

Mutant survivors
----------------

Of the nineteen rows that survived their catching test at commit ``105fa93``,
two are now killed by top-level tests that their rows name, four are proved
equivalent from reset by ``dv/mutants/prove.py``, and two are waived in the
table with their reasons (the two the requirement allows). Four rows left the
table because their lines are gone (M12 and M16 in the router, M20 and M22 in
the governor's weight unit), and four new rows were drawn from the router and
the governor (M55 to M58), of which M57 survives. Every surviving row that is
neither proved nor waived is listed in ``dv/known_failures.txt`` and reported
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
       since the core reset.
   * - M33
     - Killed by ``top_payload_small``. The error event register reads 1
       in the first cycle after reset, so stream control sends an error
       event for stream 0.
   * - M21, M26, M38, M53
     - Proved equivalent from reset (see the mutant chapter).
   * - M39
     - Waived. The fault changes ``MBIST_STATUS`` bits 7:4 from
       reset until the first MBIST start, where they read 15 instead of
       0. The MBIST chapter gives no value before the first run, so no
       test can expect one. The change is visible at the node's register
       port, so the row is not equivalent either.
   * - M44
     - Waived. The merge lowers its ready one byte count
       earlier, which stalls the decoder one cycle in six while the
       merge writes the RAM. Words, flags and their order do not change.
       The repair path chapter gives no cycle timing for the merge, and
       the boot time stays inside its limit:
       ``fuse_reader_budget_two_large`` (seed 1) reaches repair-done
       after 9,030 cycles with the fault and 8,784 without it.
   * - M57
     - Reset value of the governor's tile table type field (all ones
       instead of zero). The field is loaded by each tile's
       repair-loaded response and admission waits for repair-done, so
       only a read of the tile table before repair-done sees it, and the
       register chapter gives no value for it. Not proved equivalent.
   * - M07
     - The register file's window request fields read all ones from
       reset while valid is low. The proof at ``fz_regs``, with the
       fields compared only while valid, was undecided after 300 s, so
       its reader steps at ``fz_governor_tiles``, ``fz_stream_stats``,
       ``fz_fuse_regs`` and ``fz_fuse_prog`` were not run.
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
   * - MBIST abort of a paused engine
     - Not reached at the top level, because the completion timeout does not
       run for a paused stream. The node test runs it against forced engine
       outputs only.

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
       the testbench model every cycle in the governor tests. In ``make
       formal`` the structural invariants, the total-at-most-live part and
       the budget read-off are proved unbounded, but the three sum parts were
       undecided, so the invariant is shown unbounded only on the condition
       that the sums hold, and from reset for 17 steps (see below).
   * - Power: 90% average utilization with 64 queued groups
     - Met on the test case, with almost no margin.
       ``top_budget_utilization_large`` in ``make test`` measured 90.1% of a
       budget of 48 over 14,356 cycles from the first admission to the last
       (seed 1, commit 50c2da6), read from ``WEIGHT_ACC_LO`` and
       ``CYCLE_LO``. This is the second attempt, under the aging rule of the
       stream control chapter, in which every older queued stream counts a
       pass at each admission. The first attempt measured 88.5% under the
       same rule, with one weight computed per 19 cycles and a walk of one
       stream per cycle. Counting passes for the oldest queued stream only
       reached 90.7% in a trial, but it departs from the aging rule and was
       not kept. A trace of the governor's state in a run of the same case
       (90.0%, before the node's fill records were dropped), which is not
       part of the test, put about 84% of the unused budget-cycles in cycles
       where an aged stream that does not fit blocks the walk, 12% in cycles
       where no queued stream fits the budget left, and 4% in the walk
       between a stream fitting and its admission. The figure depends on the
       mix. Groups of this case weigh up to the whole budget, and such a
       group is admitted only once the budget has drained.
   * - Budget decrease within the bound of the stream control chapter
     - Met without other response traffic, missed with it.
       ``top_budget_decrease_quiet_large`` in ``make test`` lowers the target
       under four streams at divisors 4, 6, 9 and 16 with no fail entries
       (seed 1, commit 6f9e938, which holds the register file's setup-phase
       decode and the governor's registered target): 426, 288, 410, 301 and
       427 cycles from the write to the budget-reached interrupt against a
       bound of 567 with the divisor-16 stream pausing alone (64 tiles), and
       379 against 733 with three streams pausing (224 tiles).
       ``top_budget_decrease_large``, the same with three failing slots per
       stream, measured 890, 288, 538, 313 and 423 against 567 and 469
       against 733, see the failing tests. The counts include up to two
       cycles of interrupt latency, the APB access phase in which the write
       lands and the cycle in which the governor takes the target. Before
       those changes the figures were 471, 291, 413, 304, 426 and 366 without
       fail entries, and 916, 299, 546, 315, 433 and 449 with them.
   * - Encoder at one byte per cycle
     - Met. ``top_program_small`` and ``top_program_large`` run a dry run
       before their first session, and ``top_target_prog_one_large`` and
       ``top_target_prog_two_large`` before every session, each checking
       ``PROG_ENCODE_CYCLES`` against the bytes plus at most 8 flush cycles
       (``make test``, seed 1). The 3% session of
       ``top_target_prog_one_large`` took 7,440 bytes in 7,445 cycles (0.999
       bytes per cycle), the 2% and 1% sessions of
       ``top_target_prog_two_large`` 5,760 bytes in 5,765 cycles and 3,040 in
       3,046, and the four-tile sessions of ``top_program_small`` and
       ``top_program_large`` 320 bytes in 325 cycles (0.984). At unit level
       ``lz_encoder`` gave 1.000.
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
       ``make synth SYNTH_BLOCKS=ctrl`` at commit 6c6b3e3: ``fz_ctrl`` has
       286,237 cells, 60,317 of them registers. By the synthesis tool's own
       layout estimate it misses 1.876 ns by 16 ps, on a reset path from
       ``trst_n`` to the asynchronous reset pin of the write-side reset
       synchronizer of the TAP response FIFO
       (``u_tap.u_access.u_response_fifo.u_wr_reset_sync``). The report's
       fan-out wire estimate gives -249 ps, worst from ``psel`` into the
       register file's error counters and weight shadow registers
       (``u_regs.error_count_q``, ``u_regs.weight_hi_shadow_q``). Static
       timing without wire load gives +225 ps setup at the slow corner (the
       stream slots' ``ready_q``), +837 ps at the fast one, and +21 ps and
       +18 ps hold. A path report on that netlist with the same fan-out
       estimate gives the governor's worst path as -71 ps, from the
       completion timeout's stream (``scan_stream_q``) through the state
       check of a timed-out pausing stream into ``charged_q``. The
       completion-timeout age subtract is not among the 15 worst governor
       endpoints, the last of which is at -11 ps. In the three runs before it
       (commits d3e54e3, 8190e0d and 62b1b20) the governor's worst paths were
       -201 ps, -105 ps and -132 ps by that estimate: the release by a state
       word write into the totals, then the admission decision into the
       totals and into the aged flag. Each now starts at a register. The cell
       count rose from 181,023 at commit a34985f, and the synthesis tool puts
       about 39% of the gates in ``fz_stream_ingress``.
       ``make synth SYNTH_BLOCKS=ctrl`` at commit 94b4988, before the
       changes below: 282,609 cells (60,347 registers). The layout estimate
       misses 1.876 ns by 21.4 ps on the same ``trst_n`` path. The fan-out
       estimate misses it by 367.9 ps, now in the governor, from the live
       budget (``live_q``) through the compare for a pending decrease and the
       pause decision into ``charged_q``. Static timing without wire load
       gives +49.9 ps setup on that path at the slow corner, +878.7 ps at the
       fast one, and +21.1 ps and +18.3 ps hold.
       Commit d7610f7 decodes the APB address of both requesters in the setup
       phase into a registered one-hot write select and acts on it in the
       access phase, and commit c63996c cuts ``trst_n`` from the core clock
       and ``rst_n`` from the test clock in ``syn/fz.sdc``, because each
       reaches the other clock only at the input of a reset synchronizer. At
       commit c63996c (284,392 cells, 60,437 registers) no path from ``psel``
       is among the ten worst by either estimate. The layout estimate still
       misses by 20.7 ps on the ``trst_n`` path, which it times despite the
       clock groups and the new exception. The fan-out estimate gives
       -140.5 ps, from the registered clear of an error counter
       (``u_regs.write_select_q``), which synthesis had put in front of the
       counter's carry chain by sharing one add, and -132.8 ps in the
       governor from ``live_q`` into ``total_q``. Static timing without wire
       load gives +192.2 ps and +868.1 ps setup, +21.1 ps and +14.9 ps hold.
       Commit fb65bd5 decides the completion timeout from registers (the
       stream's state flags and a one-hot of its number, taken in the join
       stage), and commit bd3f951 registers the governor's target and its
       pending-decrease flag. At commit bd3f951 (284,949 cells, 60,520
       registers) the layout estimate gives -21.9 ps (``trst_n``), -19.5 ps
       from the scheduler's ``pausing_q`` into the stream slots'
       ``ready_q`` and -16.0 ps from the admission's ``check_weight_q`` into
       the state table. The fan-out estimate gives -224.7 ps from ``live_q``
       into ``total_q``, through the 64 weight compares of the resume pick.
       No completion-timeout path is among the ten worst of either estimate.
       Static timing without wire load gives +147.5 ps and +894.2 ps setup,
       +21.1 ps and +14.9 ps hold.
       Commit 9df9ae7 registers each stream's weight compare with the live
       budget, commit 3a6d917 selects a cleared error counter's value after
       the saturating add, and commit 511f31c also cuts the joined reset of
       the dual-clock FIFOs as a net. At commit 9df9ae7 (284,181 cells,
       60,599 registers) the layout estimate misses by 44.1 ps, from
       ``trst_n`` into the second stage of the reset synchronizers of the
       TAP injection and response FIFOs, which the cut through the net did
       not reach. The governor's worst path by that estimate is +64.9 ps.
       The fan-out estimate gives -136.0 ps, from the release pick
       (``clear_pick_valid_q``) through a read of the state table by stream
       number into ``pausing_q``, and no path from ``live_q`` or the error
       counters is among the ten worst. Static timing without wire load
       gives +165.4 ps and +921.3 ps setup, +21.1 ps and +14.9 ps hold.
       Commit 4875218 cuts ``trst_n`` whole in the block constraints, the
       only exception that removed the path from the layout estimate on a
       small design with the same reset synchronizers, commit 1d43bf0 lets
       the scheduler's grant select between two ready counts in the stream
       slots, and commit 7c5fc29 takes the released stream's class from a
       registered one-hot instead of reading the state table by number.
       ``make synth SYNTH_BLOCKS=ctrl`` at commit 7c5fc29: 283,873 cells
       (60,725 registers). The layout estimate meets 1.876 ns with 10.3 ps
       to spare, its latest path running from the governor's state table
       into ``total_q``. No ``trst_n`` path remains. The fan-out estimate
       still misses by 266.2 ps, from the release by a state word write
       (``clear_pick_valid_q``) through the choice between the two release
       picks and their weights into ``charged_q`` and ``pausing_q``, so the
       one-hot did not shorten the release path by that estimate, and the
       target stays missed with that figure. The admission walk, from
       ``total_q`` through the 64 weight-fit compares and the age pick into
       ``u_admit.pick_stream_q`` and ``empty_q``, gave -56.0 ps by the
       fan-out estimate at commit 9df9ae7 and has not been changed. Static
       timing without wire load gives +114.2 ps setup at the slow corner,
       +876.1 ps at the fast one, and +21.1 ps and +14.9 ps hold. No layout
       has been run.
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
       ``make synth`` of the cluster tile at commit f976c4c, with the
       router's registered stage 1 flags: ``fz_cluster_tile`` misses
       1.876 ns by 54 ps by the synthesis tool's own layout estimate
       (144,183 cells, 29,873 of them registers). The latest path runs from
       a node's MBIST fail bits (``u_data.fail_bits_q``) into its redundancy
       analysis CAM (``u_ra_cam.pick1_index_q``), and the report's fan-out
       wire estimate (-183 ps) puts the worst path from a node's response
       flit index (``u_resp.flit_index_q``) into the hub's response merge
       FIFO. Neither path is in the router. The router's worst path by the
       layout estimate is the tile link credit, from an input VC's registered
       any-request flag through both arbiters, and it meets the clock with
       1 ps to spare. At commit d69dfa4 the same credit, then driven from a
       read pointer through the request logic, was the tile's worst path.
       Static timing of the netlist without wire load gives +138 ps setup and
       +37 ps hold at the slow corner, and +387 ps setup and +17 ps hold at
       the fast corner. Inside the router, at the slow corner without wire
       load, register-to-register paths have at least +414 ps, the tile link
       credit +572 ps, a returned credit into the room flags +783 ps, and the
       hub's multicast credit into a multicast request flop +282 ps. The tile
       has grown by the node and hub work since commit d69dfa4. No layout has
       been run.
       The tile grew from 77,149 to 143,872 cells between commits d69dfa4 and
       a38ec36 because the MBIST units of the nodes became live. At commit
       d69dfa4 the node tied the MBIST start marker low, so synthesis removed
       every node's MBIST engine, data path, signature, redundancy analysis
       CAM and cover as constant logic. Commit 5c10624 connected the marker.
       The register bits of the elaborated RTL barely changed (28,883 at
       d69dfa4, 29,597 at a38ec36), while the synthesized registers rose from
       18,177 to 29,857. Counted by the registers that each cell drives, in
       the ``make synth`` netlist of commit 2d7dfc1 the four MBIST units hold
       62,624 of the tile's 149,640 cells and 11,516 of its registers (the
       redundancy analysis CAM and cover about 17,700 and 16,500 cells, the
       signature 8,600, the data path 8,100). The repair loaders hold 20,175
       cells, the router about 27,000 and the hub about 9,200. Most of the
       remaining growth is in the router's registered stage 1 flags and the
       shifter's pause and resume logic, whose elaborated register bits grew
       by about 270 and 430 between the two commits.
       ``make synth`` of the cluster tile at commit 9d6aa55, with the
       redundancy analysis picks found by a prefix count instead of two carry
       chains per stage, and the response merge's buffer write registered:
       150,721 cells, 30,428 of them registers. The layout estimate misses
       1.876 ns by 12 ps in the redundancy analysis cover (``pick_q`` to
       ``col_q``), and the fan-out estimate by 265.6 ps in the CAM's apply
       stage (``must_col_q`` through the must-repair filter, the column
       compares and the entry counts back to ``must_col_q``). The merge path
       from ``u_resp.flit_index_q`` is no longer among the ten worst paths of
       either estimate. At commit 651c919, where the apply stage compares
       every pick with the stored columns beside the filter and the cover
       holds its pick one-hot, the figures were -35 ps and -137.4 ps, and
       the response merge path ended at the staged flit with +434 ps at the
       slow corner without wire load. At commit 2d7dfc1, with the other
       entries of a new column counted up to three by threshold flags and the
       cover's chosen slots rebuilt from its entries, they were -13 ps
       (cover ``pick_q`` to ``col_q``) and -173.6 ps (CAM ``pick2_index_q``
       through the kept column count and the union count to
       ``entry_col_q``), with +160.8 ps setup at the slow corner without wire
       load. The two estimates move by tens of picoseconds between runs
       with small changes.
       ``make synth`` of the cluster tile at commit 8c4ef37, where the apply
       stage also selects its two kept columns with flags in place of a
       running count: ``fz_cluster_tile`` misses 1.876 ns by 42 ps by the
       synthesis tool's own layout estimate and by 188.5 ps by the report's
       fan-out wire estimate (150,018 cells, 30,548 of them registers). The
       latest path by the layout estimate is still the redundancy analysis
       cover's record stage, from ``u_ra_cover.pick_q`` through the chosen
       set's first slots, the column order and the record fields to
       ``u_ra_cover.col_q``. Its latency is part of the fixed MBIST overhead
       of 14 cycles, so it was not given another register. The worst paths by
       the fan-out estimate now lie outside the redundancy analysis and the
       response merge, from the node's ingress order FIFO read pointer to the
       lag estimate (``u_lag.growth_q``, -188.5 ps) and from the hub's
       multicast ``pending_q`` into the ingress slot words (-182.3 ps). No
       CAM path is among the ten worst. Static timing of the netlist without
       wire load gives +184.6 ps setup and +37.1 ps hold at the slow corner,
       and +382.0 ps setup and +17.3 ps hold at the fast corner. No layout
       has been run.
       Commit 9abea07 shortens that record stage, which shifted the columns
       through all 16 slots in a chain, by marking the two lowest slots with
       prefix flags. ``make synth`` at commit 9abea07 gives
       149,838 cells (30,548 registers). The layout estimate misses 1.876 ns
       by 23 ps, with the latest path now in the cover's first stage
       (``u_ra_cover.stage1_slot_valid_q`` to ``u_ra_cover.fits_q``). The
       fan-out estimate misses it by 280.0 ps, from the CAM's
       ``pick2_index_q`` through the apply stage to ``entry_row_q``, so the
       apply stage is again the worst path by that estimate. Static timing
       without wire load gives +122.0 ps setup and +37.1 ps hold at the slow
       corner, and +382.0 ps setup and +17.3 ps hold at the fast corner.
       At that commit the apply stage read and wrote the CAM state for one
       fail per cycle in a single stage.
       The registered buffer write adds one cycle between a node's response
       flit and the router, and keeps one flit per cycle and the packet-atomic
       round robin.
       At that commit the hub computed ``hub_node_ready`` from the flit that a
       node offered in the same cycle, through the merge's round robin, and
       the node's packetizer advanced on that ready, a loop across the node
       and the hub.
       Commit 13a8f70 splits the CAM's apply stage in two. A match stage
       compares the fail with the CAM state and with the fail ahead of it,
       and the apply stage adds the writes of that fail to the match results,
       so one fail per cycle is kept. The two extract stages became one,
       which takes the four lowest failing columns with the shared prefix
       count, so the CAM's latency and the 14-cycle MBIST overhead are
       unchanged. The row and column values are written on every fail into
       the lowest free entry and the target's open slots, which are read only
       once their valid flags are set, so their enables no longer wait for
       the placement decision. The same commit counts the cover's forced
       columns with a tree of threshold flags instead of a chain through the
       16 slots. Commit e923c21 registers the merge's ready to the nodes and
       picks the next packet a cycle ahead from the heads that wait, which
       cuts the loop and keeps one flit per cycle and the packet-atomic round
       robin (a packet that reaches an idle merge waits one more cycle).
       Commit e2c32ed writes the node's slot words with enables from
       registers alone, so the hub's flit reaches only their data pins.
       ``make synth`` at commit 10803cf: 152,021 cells (30,288 registers).
       The layout estimate meets 1.876 ns with 9 ps to spare, with the latest
       path from a router input's ``any_request_q`` to the tile link credit.
       The fan-out estimate misses it by 95.4 ps in the cover's record stage
       (``u_ra_cover.pick_q`` to ``col_q`` and ``row_q``), and no CAM path is
       among its ten worst paths. Static timing without wire load gives
       +142.5 ps setup and +37.1 ps hold at the slow corner, and +381.6 ps
       setup and +17.3 ps hold at the fast corner. The worst path at the slow
       corner runs from the hub's multicast ``pending_q`` into a node's clock
       gate enable (``u_clk_gate.enable_latch``), through the node's busy
       flag. On that netlist without wire load the CAM's apply stage has
       +338.5 ps (into ``must_col_q``), its match stage +1,341 ps, its extract
       stage +539 ps, the cover's candidate stage +894 ps, the merge's ready
       +413 ps and the node's slot words +850 ps. The redundancy analysis
       proof (``fz_ra``) passes its 13 steps on the split CAM and cover in
       150 s (``make formal``).
       Commit 3a2540a shortens the cover's record stage, the fan-out
       estimate's worst path at commit 10803cf. The pick stage keeps the
       chosen entry set in place of the one-hot pick and marks the first
       matching candidate with the shared prefix count, and the record stage
       selects the column fields (IO index plus 1) that are summed from the
       CAM registers beside the selection, in place of adding 1 after it. The
       rows are listed by prefix flags in place of a running count.
       Commit 8ceeee4 leaves the offered flit out of the node's busy flag,
       which took the hub's multicast ``pending_q`` into the node's clock
       gate enable. ``make synth`` at commit 317316a, which holds both:
       152,434 cells (30,176 registers). The layout estimate misses 1.876 ns
       by 4 ps, and the fan-out estimate by 280.1 ps, both on the same path
       from a node's ingress order FIFO read pointer
       (``u_ingress.u_order_fifo.read_ptr_q``) into the shifter's lost strobe
       count (``u_shifter.lost_strobes_q``). All ten worst paths of the
       fan-out estimate now lie in the shifter, and none is in the
       redundancy analysis, the hub or the slot words. Static timing without
       wire load gives +150.1 ps setup and +37.1 ps hold at the slow corner,
       and +390.4 ps setup and +17.3 ps hold at the fast corner, with the
       same shifter path as the worst. The hub's multicast ``pending_q`` is
       no longer among the ten worst paths at the slow corner.
       ``make synth SYNTH_BLOCKS="cluster ctrl"`` at commit 12ccc2d, after
       the branches above were merged with the change that gives the test
       node its tile coordinates as ports: ``fz_ctrl`` has 285,184 cells and
       meets 1.876 ns with 5.5 ps to spare by the layout estimate (latest path
       ``clear_pick_valid_q`` to ``pausing_q``), misses it by 262.7 ps by the
       fan-out estimate, and gives +106.0 ps setup at the slow corner without
       wire load. ``fz_cluster_tile`` has 150,714 cells and misses by
       372.6 ps (layout estimate) and 471.3 ps (fan-out estimate), with
       -169.6 ps setup at the slow corner without wire load, every one of its
       ten worst paths running from the hub's multicast ``base_ptr_q``
       through the hub's credit into a router input's multicast and escape
       request flags. The same run with only ``fz_node.sv``,
       ``fz_node_resp.sv`` and ``fz_cluster_tile.sv`` put back to
       coordinates as parameters (a trial, not committed) gave 152,434 cells,
       -4 ps, -280.1 ps and +150.1 ps, the figures of commit 317316a. A trial
       that only renamed a signal of ``fz_node_resp.sv`` gave the port
       version's figures exactly. The logic after constant propagation is
       the same in both forms, so the difference lies in how synthesis
       builds the tile, and its cause was not found. The tile misses the
       clock in both forms, and the port form, which the Verilator libraries
       of the top-level testbench need, is the one committed.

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
     - Outside CI, because three governor proofs are undecided and an
       undecided proof counts as a failure. The last full run passed 9 of 12
       proofs in 649 s with
       two proofs at a time. The governor proofs were run again after the
       scan order invariants were added (see the formal proofs chapter). The
       governor's structural invariants now include the registered budget
       target, pending flag, weight compares and the release and timeout
       one-hots. The router and mesh checks have a time limit of 10 minutes
       of their own, because on a loaded machine they take over twice their
       time alone (about 140 s and 130 s). The governor's
       sum parts (``fz_governor_charged``, ``fz_governor_pausing``,
       ``fz_governor_both``) are undecided at their 300 s limit and were
       undecided after 10 minutes with yices and bitwuzla, so the unbounded
       budget proof is incomplete. The bounded check of every governor
       property holds for steps 0 to 16. The redundancy analysis proof covers
       up to four fails (13 steps), and the first step with five fails was
       undecided after 10 minutes. The router's flit order is a bounded check
       of 8 cycles, because its induction needs invariants over every buffer
       slot. The mesh proof is bounded at 7 cycles, so its delivery bound of
       24 cycles is not shown. The round trip is bounded at 30 steps, short
       of the 36-cycle round trips seen in simulation and of its 40-cycle
       bound. The router and mesh proofs replace the clock gates by a
       pass-through. The governor proofs run at four streams and four tiles,
       with the timeout, aging, tile table and weight results cut free. The
       mesh proof's ``duplicate``, ``data`` and ``delivered`` have no
       concurrent twin. The stream buffer proof is not written.
       ``make formal FORMAL_JOBS=3`` on the merged design (commit 6bdf1da,
       with the set bit count in word shifts) ended 8 passed, 4 failed in
       1,109 s on a loaded machine: the three sum parts as above, and
       ``fz_ra``, which hit its 300 s limit. Run alone on the same commit
       (``FORMAL_ONLY=fz_ra``), ``fz_ra`` passed its 13 steps in 258 s.
   * - ``make coverage``
     - Outside CI, because a whole run (every part, the large build's
       top-level part included) has not been timed against CI's limit. It was
       run end to end only over the unit part, which gives
       98.9% of lines, 97.7% of branch arms and 16 of 17 cover point groups
       (see the coverage chapter). With the small top-level part added the
       figures are 99.3% and 98.6%, but the cover points of that measurement
       were counted by cover modules that still counted from time 0, and
       the rebuild of the top-level model with the corrected modules waited
       55 minutes for a build slot and was stopped. The ``response_subtype`` group therefore has no valid hit of a
       paused response or of a write acknowledge at egress yet. The mesh
       part's builds waited for a build slot and were not measured, and the
       large build's top-level part needs its model to fit in memory. In that run the ``top_small``
       part failed its run check on seeds 3 and 4 of
       ``top_random_state_small``, which failed under plain Verilator too
       until the reset synchronizer and the TAP outputs were gated with their
       resets (see the TAP start row under weaknesses). The part was not run
       again after those changes. The wall time of a whole run is not known, so the
       half-hour aim is not shown. These reachable lines are never reached:
       the token count saturation of ``fz_compressor.sv``; in
       ``fz_fuse_prog.sv`` a failed word while the marker, the mask, the
       CRC, the length, the commit word or the length of an aborted session
       is programmed, and a read of ``PROG_NEXT_FREE`` without a valid walk;
       in ``fz_fuse_walk.sv`` an array end with no good session, a done
       marker seen before the load ends, and the else arm of the FIFO wait;
       a pulse width of 0 in ``fz_fuse_word.sv``; a saturated product in
       ``fz_governor_weight.sv``; the abort of a paused engine in
       ``fz_node_mbist_engine.sv``; three or more fails in one row or column
       group of ``fz_node_ra_cam.sv``; a header-only data packet for a closed
       stream and a header-only command in ``fz_stream_ingress.sv``; and a
       read of word 3 (admitted cycles) of the stream window in
       ``fz_stream_stats.sv``. Two holes are likely artifacts of Verilator.
       The arms of ``decode_target`` in ``fz_regs.sv`` end in ``return`` and
       count 0, while its fall-through arm counts every call, although the
       register tests access every window. The else arm of the tile bound in
       the mask loop of ``fz_fuse_merge.sv`` counts 0 in the small build,
       where half of each mask word lies past the last tile.
   * - Tests under Verilator
     - Every manifest says ``verilator: yes``, and no model is built with
       warnings made non-fatal. The top-level models link
       the test node and the tile core as Verilator libraries (see the test
       plan's Verilator chapter), and the UNOPTFLAT waivers of those builds
       are listed there. The last runs used
       ``python3 dv/run_tests.py --sim verilator -j 2`` on a loaded machine.
       The 26 top-level manifests of the large build ran for the first time
       (26 runs, seed 1). 24 passed, and ``top_budget_decrease_large`` and
       ``top_continuity_heavy_large`` failed as listed under failing tests
       (the first decrease took 890 cycles here against the bound of 567).
       The model built in 676 s with a peak of 2.7 GB, where the flat build
       had been killed at 14.3 GB before it wrote any C++. The 35 top-level
       manifests of the small build passed on every seed (59 runs) except
       ``top_random_state_small`` seeds 3 and 4, which failed at the TAP's
       start until the reset synchronizer and the TAP outputs were gated with
       their resets (see the TAP start row under weaknesses). A first run with the node library started from
       random values failed seed 2 of every small manifest at time 0, which
       the test plan's Verilator chapter explains.
       ``mesh_small`` and ``mesh_large`` passed on every seed (5 runs), and
       so did ``node`` (5 runs), after the node's coordinates became ports.
       The other unit manifests were not run again in this round. None of
       them instantiates the node or the mesh stand-in.
       ``diag_subset`` passed under Verilator (seed 1, with
       ``--exact diag_subset``) once only tile (2, 1) ran the gate netlist.
       Its log held the same 610 fail entries as that of the default
       simulator, and its build needed no waiver. ``tile_model``,
       ``top_boot_small``, ``top_multicast_small`` and ``node`` passed again
       under Verilator after that change (12 runs).
       On main after the merges (commit 35775bc), every small top-level
       manifest and ``diag_subset`` passed under Verilator on every seed
       (``python3 dv/run_tests.py --sim verilator -j 3 --exact`` with the 38
       manifests, 72 runs, 0 failed), ``top_random_state_small`` seeds 3 and
       4 and ``top_random_mix_small`` seeds 1 to 8 among them.
       The large-build top-level model of commit 6bdf1da built in 1,311 s
       with a peak of 2.7 GB on a loaded machine. Of its 27 manifests (seed
       1, and seed 2 of ``top_random_mix_large``), 25 passed in 26 runs,
       among them both seeds of ``top_random_mix_large`` and
       ``top_budget_utilization_large``, and ``top_budget_decrease_large``
       and ``top_continuity_heavy_large`` failed as listed under failing
       tests. ``mesh_large`` passed on both seeds on the same commit.
   * - ``make model``
     - Outside CI. The mesh flow-control model found no error in 702,889
       states in 256 s on a loaded machine, close to the 300 s cut-off that
       ``make model`` applies. The stream protocol model found no error in
       443,856 states in 21 s. Its liveness properties were not shown to fail
       by a planted fault, and it leaves out time, MBIST on two nodes and
       events (see its chapter).
   * - ``make pnr``
     - Not run on any block. The equivalence step is not written.
   * - ``fz_lz_roundtrip`` proof
     - Outside CI. Bounded at 30 steps, the largest depth that decided within
       5 minutes, see the formal proofs chapter.

Verilator models
----------------

These are the build and run times of each Verilator model, as the runner
printed them, on a loaded machine. Build time is Verilation plus C++ compile,
and the library builds of a top-level model are listed beside it. Peak memory
is that of the build's largest process. Rows without it come from earlier runs,
before the node's coordinates became ports and the runner reported it. Run
time is the range over the model's runs. Every run listed passed unless its
row says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 30 24 12 18 16

   * - Model (manifests)
     - Build
     - Peak memory
     - Runs
     - Run time
   * - ``fz_top_tb``, large (26 ``top_*_large``)
     - 676 s (216 s + 429 s), node
       library 16 s, tile core
       library 12 s
     - 2.7 GB
     - 26, of which 24 passed
     - 21 to 621 s
   * - ``fz_top_tb``, small (35 ``top_*_small``)
     - 104 s (47 s + 54 s), node
       library 9 s, tile core
       library 9 s
     - 0.7 GB
     - 61, of which 59 passed
     - 0.7 to 15.4 s
   * - ``fz_top_tb``, small, netlist tile (``diag_subset``)
     - 194 s (112 s + 76 s), node
       library 16 s, tile core
       library 8 s
     - 0.8 GB
     - 1
     - 48 s
   * - ``tb_mesh``, large (``mesh_large``)
     - 843 s (366 s + 442 s)
     - 3.5 GB
     - 2
     - 3.0 to 3.4 s
   * - ``tb_mesh``, small (``mesh_small``)
     - 223 s (57 s + 160 s)
     - 0.8 GB
     - 3
     - 0.5 to 0.6 s
   * - ``tb_node`` (``node``)
     - 947 s (613 s + 331 s)
     - 0.3 GB
     - 5
     - 2.3 to 3.4 s
   * - ``tb_router_4x4`` (3 ``router_*``)
     - 114 s (42 s + 70 s)
     - not measured
     - 8
     - 0.1 to 3.1 s
   * - ``tb_router_2x2`` (6 ``router_*``)
     - 37 s (5 s + 31 s)
     - not measured
     - 17
     - at most 0.5 s
   * - ``tb_router_chain`` (2 ``router_*``)
     - 37 s (5 s + 31 s)
     - not measured
     - 4
     - at most 0.1 s
   * - ``tb_governor`` (``governor_small``)
     - 107 s (25 s + 80 s)
     - not measured
     - 5
     - 1.0 to 2.4 s
   * - ``tb_governor`` (``governor_props_small``)
     - 86 s (31 s + 53 s)
     - not measured
     - 2
     - 0.9 to 2.3 s
   * - ``tb_governor`` (``governor_large``)
     - 77 s (31 s + 44 s)
     - not measured
     - 3
     - 3.1 to 6.2 s
   * - ``tb_mbist`` (``mbist``)
     - 63 s (7 s + 55 s)
     - not measured
     - 3
     - 5.2 to 8.9 s
   * - ``tb_fuse_prog`` (``fuse_prog_small``, ``fuse_prog_large``)
     - 58 s and 49 s
     - not measured
     - 6
     - 0.3 to 2.9 s
   * - ``tb_fuse_reader`` (24 ``fuse_reader_*``)
     - 47 s for each build
     - not measured
     - 48
     - at most 0.1 s
   * - ``tb_stream_ctrl``, ``tb_tap``, ``tb_lz_encoder``, ``tb_hub``,
       ``tb_port_bridge``, ``fz_tile_model_tb``
     - 31 s to 36 s each
     - not measured
     - 34
     - at most 8.1 s
   * - ``fz_top_tb``, small (``top_random_mix_small``,
       ``top_short_packets_small``)
     - the small model above
     - as above
     - 10, all passed with the TAP output gate (seed 4 of
       ``top_random_mix_small`` failed at cycle 0 before it)
     - 27 s to 38 s
   * - ``tb_regs``, ``tb_resp_sink``, ``tb_lz_decoder``, ``tb_lz_roundtrip``,
       ``fz_sram_tb`` and the five primitive testbenches
     - 11 s to 27 s each
     - not measured
     - 34
     - at most 0.6 s

Weaknesses found by reasoning
-----------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Unit
     - Weakness
   * - Top-level Verilator models
     - The node and the tile core run as Verilator libraries behind wrappers
       that treat every output as combinational from every input. The
       UNOPTFLAT waivers that this needs would also hide a real loop through
       a node or a core in these builds, which ``make elab`` and a
       ``--flat`` build still catch. The node library starts from zero, so
       these runs never start a node from random values (its unit testbench
       does). Nothing inside a node or a core can be reached by a
       hierarchical name from the top-level testbench under Verilator.
       Coverage through a library was seen on a small example only, not on
       the project's coverage flow.
   * - TAP start under Verilator
     - ``top_random_state_small`` and ``top_random_mix_small`` failed on seed
       4 under Verilator, at the top-level testbench's check that ``tdo`` and
       ``tdo_en`` are low 1 ns after its first TAP reset. Two things met. The
       controller's reset is the gated output of the TAP reset synchronizer,
       and under Verilator that output can start low, or ``trst_n`` can
       start low, so setting ``trst_n`` low at time 0 gives the controller no
       falling reset edge. The ``tdo`` and ``tdo_en`` flops then keep their
       random start values until the first falling edge of ``tck`` at 20 ns.
       The testbench's TAP interface also holds its own copy of ``tck`` with
       its own start value. When that copy starts at 1 it falls at time 0, and
       the TAP driver makes its check at 1 ns, before any edge of ``tck``. A
       model built with a trace changes the start values, so its seed 4
       passed, and seeds 10, 18 and 23 of that model failed the same check
       (40 seeds of the ``reset_small`` case). The waveform of seed 10 shows
       ``trst_n`` and the controller's reset low from time 0, ``tdo_q`` and
       ``tdo_en_q`` at 1, the controller in Exit1-IR until the first rising
       edge of ``tck`` and both outputs low from the first falling edge.
       IEEE 1149.1 puts the controller in Test-Logic-Reset while ``trst_n``
       is low, where ``tdo`` is inactive, so the check stands. The controller
       now gates ``tdo`` and ``tdo_en`` with its reset (see the TAP chapter's
       notes), which in silicon changes nothing, and the TAP unit test checks
       both outputs with ``trst_n`` low from the start, before any edge of
       ``tck``. Under Verilator, with the model built by
       ``dv/run_tests.py``, every seed of ``top_random_mix_small`` (1 to 8),
       ``top_random_state_small`` (3 to 5) and ``top_reset_small`` (1 and 2)
       passed, and so did the ``reset_small`` case run by hand on seeds 1 to
       40, which covers ``top_random_state_small`` seeds 1 to 5. A harness
       (not kept) of the synchronizer and the controller, started as the
       testbench starts them, failed the check on 19 of 200 seeds before the
       gate and on none after it. The traced model, rebuilt with the gate,
       passed on all 40 seeds. Its seeds 10, 18 and 23 start as before with
       ``tdo_q`` or ``tdo_en_q`` at 1, and the waveforms show ``tdo`` and
       ``tdo_en`` low from time 0. With the old controller the new unit
       check failed on seed 15 of seeds 1 to 20. The unit test passed on
       seeds 1 to 40 under Verilator once its access cut by a core reset was
       held at least 1,000 core cycles, because on seed 7 the access had
       finished before the reset. Under the default simulator ``tap``,
       ``fz_async_fifo``, ``fz_clock_reset`` and every small top-level TAP
       and reset manifest passed (``make test`` with ``top_tap top_reset
       top_random_state top_boot_reset top_budget_reset``). The other flops of the TAP still keep their start values until their
       first ``tck`` edge when the reset gives them no edge. Both
       testbenches hold the core reset low past that edge, so no core-clock
       logic reads them before then, and the low reset holds the checkers
       off.
       The TAP driver's first step falls at time 0 or at 20 ns, depending on
       the start value of the interface's copy of ``tck``.
   * - Redundancy analysis CAM
     - The row and column values are written on every fail into the lowest
       free entry, the target entry's open slots and the must-repair row
       slot past the count, whether or not the fail is placed. Only valid
       entries, valid slots and list slots below the count hold meaningful
       values. The cover and the match stage read nothing else, and a new
       reader of the CAM state must keep to that.
   * - Test node
     - Ingress writes the offered word into word 0 of every free slot and
       into the next word of the slot being filled, whether or not the flit
       is taken. A slot's words are meaningful only once it is full, which
       every present consumer checks first.
   * - Hub response merge
     - The merge picks the next packet a cycle ahead from the heads that
       already wait, so a response head that reaches an idle merge is taken
       one cycle after it is offered. Back-to-back packets of waiting nodes
       still leave at one flit per cycle.
   * - Reset synchronizer
     - The output is gated with the input, which puts one gate between the
       last stage and the reset tree behind it. Synthesis has not been run
       since, so its effect on the recovery paths is not measured. The last
       ``make synth SYNTH_BLOCKS=ctrl`` before it missed 1.876 ns by 16 ps on
       a ``trst_n`` path into a FIFO's reset synchronizer.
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
     - The completion timeout takes a stream's state a cycle before it acts.
       A stream that is picked to pause, to become paused or to resume in
       that cycle, is released, or sees its end marker or OPEN then, is
       checked again on its next turn, so its error can come 64 cycles (4 in
       the small build) later than the stream control chapter's 70.
   * - Governor
     - The governor reads ``BUDGET`` a cycle after the register file writes
       it, and the register file writes it at the end of the APB access
       phase, so a new target reaches the live budget and the pending flag
       two cycles later than before the timing changes at commit d7610f7.
   * - Governor
     - The pending flag, the per-stream weight compares, the timeout state
       and the release one-hot are registers that stand for compares of
       other registers. The checker asserts each equality in simulation, but
       the induction proof of ``make formal`` does not state them, which can
       leave it further from a result.
   * - Register file
     - A write lands at the end of the cycle after it is served. A read by
       the other requester in that cycle is given the written value by a
       bypass of each writable register, which the unit test checks for every
       writable register in both directions. A new writable register needs
       its own bypass.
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
     - ``fz_governor.sv`` is about 830 lines, of which about 230 are
       declarations, at the limit of the file-size rule.
   * - Governor
     - The admission walk skips a stream that is over the budget left unless
       it is aged, and a flag changes only when the walk examines the stream.
       A flagged stream whose count falls under ``AGE_LIMIT`` because the
       register was raised therefore stays flagged until it fits the budget
       left or is admitted.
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
       outputs forced by the node testbench. At the top level the pause and
       resume pass (``top_budget_mbist_pause_small``), and so does the abort
       of a running engine behind its end marker (``top_mbist_abort_small``
       and ``top_mbist_abort_large``).
   * - Test node
     - The capture phase assumes every node leaves reset in the same cycle, as
       the single reset synchronizer in ``fz_top`` gives. Nothing checks it.
   * - Router
     - Timing at 533 MHz is checked only inside the cluster tile's synthesis.
       The credit to the upstream router leaves the tile combinationally from
       the stage 1 grant and enters the neighbour's room flags through a
       multiplexer, as the credit loop needs. Synthesis times each half of
       that path against the constraint file's port budget (a quarter of the
       period), and by the layout estimate the outgoing half meets its budget
       with 1 ps to spare. Without wire load at the slow corner the halves
       take 835 ps and 611 ps (commit f976c4c), which leaves about 417 ps of
       the period for the wire between two tiles, clock skew and layout. The
       path across two tiles has not been timed as one.
   * - Router
     - The hub's credit to the router's Local output is combinational from
       the hub's own state and feeds the room flags of that output, which
       every input VC reads for its next request. In the cluster tile this
       path, from the hub's multicast state to a multicast request flop, has
       the least slack of any path into a router register (see the core
       clock row).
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
     - The netlist tile, (2, 1), is written twice, in the top-level testbench
       and in the stream generator of the diagnosis cases. Moving it needs
       both changed. A build where they differ fails to elaborate, because
       the fault forces then name gates of an RTL core.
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
     - The decrease bound is checked at six write times of one stream mix.
       The node's drain term is largest when a pause marker arrives right
       after a node took a full packet, and the tests do not aim for that
       cycle.
   * - Stream control
     - The decrease bound has no term for response traffic of other streams.
       Fail entries already queued in the nodes of streams that keep running
       (up to four entries of three flits per node) share the response VC
       and the sink's one flit per cycle with the paused responses, so a
       decrease can take that much longer, as ``top_budget_decrease_large``
       shows.
   * - Top-level testbench
     - When every tile of a large group fails in the same slot, the response
       sink receives the group's fail entries at one flit per cycle while
       events and credits share egress, so entries are dropped and counted
       with ``TREADY`` held high, as the egress chapter allows.
       ``top_budget_decrease_large`` allows those drops and checks
       ``ERR_EGRESS_DROP`` against the entries missing.
   * - Top-level testbench
     - The top-level model of the small build, with the steps these tests
       added, was built under Verilator in 18 minutes with every warning
       fatal. On it ``top_core_reset_mbist_small`` and
       ``top_tap_reset_traffic_small`` passed on both seeds under
       ``run_tests.py --sim verilator``, and ``top_mbist_abort_small`` failed
       with the same errors as under the default simulator.
       ``top_scan_abort_small`` (seeds 1 and 2), ``top_program_small``,
       ``top_reset_small`` (seeds 1 and 2) and ``top_budget_reset_small``
       passed when run on that model by hand with the runner's options.
       ``top_budget_decrease_*`` and ``top_mbist_abort_large`` ran with the
       default simulator only, because no large-build model was built.
   * - Test node
     - An abort marker of a scan stream cuts the stream once it is in the
       control slot, ahead of queued data and of the end marker. A pause
       marker that waits in the control slot still keeps the abort out, so
       an abort behind a pause takes effect only after the pause. The cut
       itself is checked by the node test only. ``top_scan_abort_small``
       checks the release after the error event and not how many records
       were shifted. The count cannot be predicted at the top level from the
       interface chapters. The error is raised between 1 and 70 cycles after
       the timeout expires, and the chapters give the wait of the abort
       marker on the link and its mesh latency only as terms of the decrease
       bound, not as exact figures, so the slot at which the abort lands, and
       with it the count, can only be bounded. A bounded check would need a
       tile monitor mode that accepts a prefix of a sequence, which the
       testbench does not have.
   * - Test node
     - The node test fails on seed 22, which is not one of its five manifest
       seeds, in the stagger case with fail queue holds: the first run leaves
       a skew of 19 cycles between the two nodes' windows and the second run,
       which takes that skew as its offset difference, sees 24. The same
       seed fails the same way with the node and testbench before the fill
       and abort changes, so the case assumes a hold pattern that the random
       response stalls do not repeat. Seeds 6 to 35 otherwise pass.
   * - Test node
     - A register packet behind a scan stream's end marker can be served
       before the stream ends, because the end marker leaves the control slot
       early. A read of the node counters sent right after the end marker can
       therefore return counts of a stream still running. Read them after the
       done event.
   * - Test node
     - The node tells fill bits from records by their place only. With S above
       0 it drops a last pattern that is cut short when its records and the
       fill after them take fewer than 32 bits, and with S at 0 it shifts fill
       that forms whole records. At the start of every later pattern whose
       bits come from the end of a packet's last word it waits for the next
       data packet before it shifts them, so a packet that arrives late there
       loses slots that the bits already held could have filled.
   * - Top-level testbench
     - ``top_random_mix_small`` and ``top_random_mix_large`` check only what
       is free of order. They open a
       group that overlaps others after them and keep overlapping later
       groups apart, so two queued streams never race for one tile, and the
       admission order of such a race is left unchecked. While egress is
       stalled (in the large build, always) they check the total of dropped
       fail entries against ``ERR_EGRESS_DROP`` but not each stream's own
       drop word, and request no write acknowledge, because an acknowledge
       may be dropped without a count that tells it apart from a fail entry.
       They read a node's scratch register only in a round that does not
       write it, and read the node counters only after the round. They make
       no core reset, no harvesting and no TAP reset, which the directed
       tests cover.
