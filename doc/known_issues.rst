Known issues
============

This is the list of failing tests, missed or unmeasured targets, checks that
do not pass, parts not yet built and weaknesses found by reasoning, one entry
and its reason each. A failing test or surviving mutant named here is also
listed in ``dv/known_failures.txt``, so ``make test`` and ``make mutants`` run
and report it without failing. The history of each figure is in the commit
log, and the current figures are in the README's results table.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``top_continuity_heavy_large``
     - A stress case beyond the four-type continuity target, which is met at
       1.30% by ``top_continuity_large``. Four tile types stream at divisor 4,
       and one type fails on 40 slots of every pattern with no fail limit.
       About 92% of the shift slots of every type lose their strobe (seed 1,
       target under 3%). The held type's fail entries exceed what the single
       response link into the controller carries, and a held node keeps its
       hub's multicast buffer from releasing, so the other nodes of that hub
       wait too. Open-loop pacing and closed-loop pacing by lag reports (not
       kept, see the design review) were tried. No more pacing work is
       planned for this case.

       Neither corrupts data nor hangs: the held node counts every slot without
       a record as a lost strobe and shifts the record in a later slot, and its
       fail entries wait in the mesh up to the log limit or are counted in
       ``ERR_EGRESS_DROP``. The node moves on once its fail queue drains,
       because the response sink takes every response flit in the cycle it
       arrives. ``top_heavy_fail_small`` runs a case of the same shape in the
       small build (four types at divisor 4, one failing on 30 of 38 slots,
       no fail limit, egress ready one cycle in four and then always ready)
       and checks that every record reaches every tile whole and in order,
       that every fail entry is logged or counted in ``ERR_EGRESS_DROP``, and
       that every stream ends. The held type lost 29% to 30% of its strobes
       there and the other three types 49% to 55%.

Missed and unmeasured targets
-----------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - State
   * - ``.ci/run`` processor time (200 minutes)
     - Missed on 8 cores. On a quiet machine with 8 cores (commit ab0aaac)
       the run took 212 minutes of processor time. Its test lane's builds
       took 4,652 s of processor time against 3,714 s in the run held to two
       cores, and its Verilator runs 4,211 s against 3,424 s, so the same
       work costs more processor time when eight jobs run at once. Why was
       not traced. The other two time targets are met, as the README's
       measured results give.

       It neither corrupts data nor hangs. It concerns the time of the
       checks, and every check passed.
   * - Average admitted weight of 64 queued groups (at least 90%)
     - Missed on 5 of the 32 seeds of ``top_budget_utilization_mix_large``
       (``make test``): lowest 89.2% (seeds 2 and 28), then 89.3%, 89.4% and
       89.9% (seeds 10, 4 and 5); the other 27 seeds give 90.1% to 93.7%.
       Figures are rounded down. Each seed draws 64 groups on the large
       build: one to four tiles, each count equally likely; a shape of that
       count (1 x 1; 1 x 2 or 2 x 1; 1 x 3 or 3 x 1; 1 x 4, 4 x 1 or 2 x 2),
       equally likely; a place anywhere on the 16 x 16 tile grid where the
       shape fits, so groups may overlap; tile type 15; a per-tile weight
       drawn evenly from those that give a group weight of 4 to 24; one
       pattern of 9 to 24 payload words of 8-bit load-only records (36 to 96
       shift cycles) at divisor 4 with no capture window. All 64 are opened
       after repair-done, with ``BUDGET`` at 48 and ``AGE_LIMIT`` at its
       reset value of 16, and the average is the growth of ``WEIGHT_ACC``
       over the growth of ``CYCLE`` between the reads after the first and
       the last admitted event. ``top_budget_utilization_large``, a mix of
       mixed tile sets, gives 92.3%. As a diagnosis outside the suite, the
       same 32 mixes with ``AGE_LIMIT`` written to 8, 24, 32 and 48 missed
       on 18, 3, 1 and 1 seeds, and with aging off (``AGE_LIMIT`` 0, which
       acts as any limit of 64 or more, since a stream among 64 counts at
       most 63 passes) on 1 seed: seed 17 gives 89.6% at 32, at 48 and with
       aging off. No ``AGE_LIMIT`` tried meets the target on every seed. The
       five seeds are listed in ``dv/known_failures.txt``.

       Neither corrupts data nor hangs: it concerns a performance figure
       only, and the budget is never exceeded.
   * - ``make synth``
     - Fails its own rule that the synthesis tool's own estimates of every
       block meet the clock (commit ce7e09c). The tool gives a worst slack
       with wires by fan-out before any repair, and a layout estimate that
       times each kept unit of a controller apart, with a share of the
       period at its ports:

       ============================  ===============  ================
       Block                         Worst slack      Layout estimate
       ============================  ===============  ================
       large cluster tile            -74.0 ps         +1.3 ps
       large controller              -69.3 ps         -31.7 ps
       small cluster tile            +1.3 ps          +14.2 ps
       small controller              -46.0 ps         -32.7 ps
       ============================  ===============  ================

       The worst paths are the router's VC arbiter priority into a
       multicast branch slot and a unicast request (large cluster tile), the
       governor's totals into its admission pick (both controllers), and the
       governor's charged count into the port of its fit unit (the layout
       estimates; next is the register file's window request into the
       repair units, -19.2 ps). At commit e5a6987 the same figures were
       -124.8 ps and +1.4 ps, -163.6 ps and -57.1 ps, -60.3 ps and +8.6 ps,
       and -273.7 ps and -57.1 ps. The shorter paths of the fuse reader,
       compressor, programmer, stream control, port bridge, TAP, router,
       hub and node took them there, in two rounds on the cluster tile and
       the fuse reader. Changes to other parts of a block moved the worst
       path of an unchanged part by up to 40 ps between runs, so a path was
       taken as closed only with a margin. The governor paths were not
       shortened.

       Every other check of ``make synth`` passes. After the buffering of
       wide nets and the hold repair, every block meets setup and hold at
       WC and BC without wires, and the whole builds timed with the blocks'
       models meet setup and hold (the README gives the figures).

       Neither corrupts data nor hangs: these are estimates before layout,
       and every layout meets setup and hold at both corners.
   * - Link and core input hold at WC
     - The link and core minimum delays take one clock tree latency for both
       corners and move it by the fast corner's shorter tree, so hold at those
       inputs is checked pessimistically at WC by about 150 ps. The repair
       after synthesis (``syn/hold.tcl``) buffers those inputs for it before
       layout, 922 to 2,856 hold cells a block in ``make synth`` at commit
       ce7e09c, and the layout keeps them.

       Neither corrupts data nor hangs: the check is pessimistic, so it adds
       hold buffers but passes no path that would fail.
   * - Equivalence of the routed netlists
     - Every routed netlist of ``make pnr`` is proved equal to its RTL (see
       the README's results), with two parts left to the checker's
       judgement of pulses on clocks and clears unchecked. In the cluster
       tile's RTL proof the reset retiming flop is cut to a box compared at
       its pins, because the checker's rule against such pulses found no
       partner of its own for it in the reference (the flop cell stores the
       complement) and dropped the whole hint ladder, after which the proof
       was undecided after 2,400 s. The box's next state, clock and clear
       are still proved as logic, and so is every clear and clock gate
       enable that the flop drives, but the rule no longer judges the flop's
       own clock and clear pins, which are wired straight to the ``clk`` and
       ``rst_n`` ports.

       The proofs of the modules with both clocks, the small build's
       ``fz_top`` and each controller's ``fz_tap`` and top level, pass with
       that rule off, so they too leave pulses on clocks and clears
       unchecked. Run by hand with one job per clock, in which the flops of
       the other clock are cut to black boxes compared at their pins (see
       ``tools/README.rst``), the small build's top and the small
       controller's top level pass with the rule on (netlists of commit
       bffcfca), and ``fz_tap`` is undecided in both jobs, with the second
       stage of a FIFO reset synchronizer as the register without a partner.
       These jobs are not part of ``make pnr``.

       Not a fault found: every compared part of the logic matches, and every
       routed netlist equals its synthesized one. The open part is the check
       that no clock or clear pulses where the RTL has none, on the pins
       named above.

Proofs short of their aim
-------------------------

Every proof of ``make formal`` passes and runs in CI. These fall short of what
was asked of them (see the formal proofs chapter).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Proof
     - State
   * - Router flit order
     - Bounded. ``fz_router_order`` runs every driven input and VC to depth 7
       and ``fz_router`` to depth 8. The reduced proofs on the Local input
       and one VC reach depth 12 (unicast, escape), 11 (multicast) and 14
       (response). None carries two maximum-length packets of every VC under
       back-pressure (about 20 steps), after two attempts. Each further step
       took two to three times as long as the one before, and property
       directed reachability was undecided after about 8 minutes. Contention
       between inputs is proved to depth 7 and 8 only, and beyond that
       checked by the ``router_order`` simulation.

       Neither corrupts data nor hangs as far as is shown: no counterexample
       exists to the proved depths, and beyond them ``router_order``,
       ``router_random_2x2`` and ``router_random_4x4`` check every flit for
       loss, duplication and order under contention. This is a bound on the
       evidence, not a fault.
   * - Governor budget invariant
     - Proved without a bound at a 5-bit budget and 2-bit tile weights (four
       streams, four tiles), and bounded from reset at 17 steps. At the
       builds' widths the sum parts are undecided after 10 minutes, so there
       the invariant rests on ``governor_props_small`` and the totals
       checker.

       Neither corrupts data nor hangs: the invariant limits power only, and
       ``governor_props_small`` and the totals checker hold it in every test at
       the builds' widths.
   * - 2 x 2 mesh delivery
     - The 9-cycle bound is proved for a packet alone in the mesh (17 steps).
       Under competing traffic no bound is shown, and in
       ``mesh2x2_props_small`` a watched flit waited up to 111 cycles. A
       multicast head waits for room for its whole packet without bidding,
       so short multicast packets from another input could hold it back
       without limit (from reading the RTL, not run). In the two builds every
       multicast packet enters the mesh at the West port of router (0,0), so
       its tree runs East along row 0 and North up each column, and no output
       of the multicast VC is ever requested by two inputs. The case needs
       multicast sources at two routers, as in the proof's harness.

       Neither corrupts data nor hangs in the two builds: the unbounded wait
       needs multicast sources at two routers, and every multicast packet of
       both builds enters at router (0,0), as stated above. This rests on
       reasoning, and ``mesh_small`` and ``mesh_large`` deliver every packet
       under competing traffic.
   * - Redundancy analysis
     - Proved for any number of fails at 4 rows, 5 IOs and 8 entries. At 4
       rows no more than 4 entries are valid, so cover candidates of entries
       4 to 7 are not reached.

       Neither corrupts data nor hangs: ``ra`` compares the CAM state and the
       cover of 3,000 memories at the full geometry of 12-bit rows and 8
       entries with its model, so entries 4 to 7 are reached in simulation.

Checks outside CI
-----------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - State
   * - Large build's top-level coverage
     - Left out of CI's coverage, whose parts are the unit, mesh and small
       top-level tests. The large top-level tests run in ``make test`` under
       Verilator without coverage, because their model alone took 23
       processor-minutes to build without it. Its model has not yet
       completed a build with coverage.

       Neither corrupts data nor hangs: it is a gap in coverage, and the large
       top-level tests still run and check in ``make test``.
   * - Coverage count check
     - ``make coverage`` fails a run in which a point counts more than 8,192
       times the run's clock cycles. Honest counts reach 4,099 per cycle,
       where a generate loop shares one counter, so the bound is loose. It
       caught the freed node counters of the top-level runs, but would not
       catch counters that are wrong by less than the bound, or in runs
       longer than 524,288 cycles.

       Neither corrupts data nor hangs: it bounds the coverage counts, not the
       design.
   * - ``make model``
     - Outside CI by the requirement. The mesh flow-control model took 256 s
       of its 300 s cut-off on a loaded machine.

       Neither corrupts data nor hangs: the model finishes within its cut-off
       and finds no error.
   * - ``governor_large`` in the four-state simulator
     - ``make test`` runs ``governor_large`` under Verilator, where every
       seed passes. Run in the four-state simulator, seed 2 fails one of
       108,843 checks ("stream 35 may pause", ``dv/governor/tb_governor.sv``
       line 180) at commit e5a6987 and at ce7e09c alike, and seeds 1 and 3
       pass. The cause was not traced.

       Not known to corrupt data or hang: the same seed passes under
       Verilator, and the failing check concerns when a stream may pause.
   * - Stream protocol model
     - The Murphi model of the stream protocol keeps a node's state per
       stream number, where a node of the design holds one stream and does
       not match a marker's stream number. It therefore cannot show an older
       stream's abort marker ending a newer stream, which the review of the
       known issues found by reading and ``stream_ctrl`` phase 12 now runs.
       The model has not been changed to a node of one stream.

       Neither corrupts data nor hangs: it limits what the model can show,
       and the scheduler's abort ordering is checked by ``stream_ctrl`` and
       its checker.

Mutant survivors
----------------

No mutant row survives without a proof or a waiver. M44 is waived for a
decoder stall timing that the repair path chapter does not define (see the
mutant chapter). The proofs of M30, M32, M34, M35, M46, M47 and five of the
six M07 steps run on the ``FZ_PROOF`` build (2 x 2 mesh, 4 streams), and M42
and the decoder step of M47 at a window of 4 bytes.
Neither corrupts data nor hangs: a mutant is a fault planted in a copy of the
design, and M44 changes only a stall timing that the repair path chapter leaves
free.

Features with open parts
------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - State
   * - TAP injection FIFO
     - No input of ``fz_top`` is specified to stall the bridge, so the
       top-level tests never fill the FIFO. The full FIFO and the abandon of
       a packet cut by it are checked by the unit test ``tap`` only.

       Neither corrupts data nor hangs: a word pushed into a full FIFO is
       dropped and counted, and a packet cut by it is abandoned and counted in
       ``ERR_TAP_ABANDON``, as the TAP chapter states and the ``tap`` test
       checks.
   * - Power-up memory test
     - Specified in the interface, stream control, MBIST and register
       chapters. The RTL has its strap input ``boot_test``, the boot table
       parameter of ``fz_top`` down to every node, the package types and
       constants and the register addresses, and the register header lists
       them. Nothing reads them yet: ``fz_boot_bist``, the band rules of the
       governor, the hold of stream packets in the port bridge, the boot-flag
       clear at OPEN, the node's boot and soft-repair runs and the boot-test
       registers are not built. A read or write of 0x0050 to 0x0060 therefore
       answers with an error, ``IRQ_STATUS`` bit 6 never sets and MBIST done
       word 1 is always 0. Every testbench ties the strap low, and no test
       drives it high. The lint waivers of ``rtl/fz_lint.vlt`` for the unread
       strap and table go with the logic that reads them.

       Neither corrupts data nor hangs: the design ignores the strap, so it
       behaves as with the strap low, which is the behaviour every existing
       test checks.
   * - MBIST abort of a paused engine
     - The node test runs it against forced engine outputs only. At the top
       level ``top_error_hold_small`` aborts an MBIST stream that was paused
       during its read-back. By the node chapter the abort marker waits
       behind the pause marker, so the engine is paused when it arrives, but
       the test infers this from the stream's timing and does not observe
       the engine.

       Neither corrupts data nor hangs: the engine goes from its paused state
       to its finish state on an abort, which the ``node`` case "MBIST: abort
       of a paused engine" checks, and the stream of ``top_error_hold_small``
       ends with its error and then runs whole again.

Weaknesses found by reasoning
-----------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Unit
     - Weakness
   * - CI job server
     - ``.ci/run`` at commit a728231 passed, but make warned at its end that
       it exited with 7 of its 8 job tokens, so one runner kept a token it
       had taken. The run of commit 34d60bd gave no such warning, and the
       runner was not found.

       Neither corrupts data nor hangs: it concerns the test harness, and a
       lost token only leaves one core idle for the rest of that run.
   * - Time limits of the proofs
     - The proofs of ``make formal`` and of ``dv/mutants/prove.py`` stop at a
       wall-clock limit. In a ``.ci/run`` of commit 0dd2761 on a machine that
       also ran layouts and syntheses (load average above 20), the bounded
       proofs ``fz_router_order_resp``, ``fz_router_order_unicast``,
       ``fz_mesh2x2_traffic`` and ``fz_mesh2x2_delivery`` and the proof of
       M34 reached their limits and failed. Run again with less load, the
       four proofs passed (``fz_router_order_unicast`` in 89 s and
       ``fz_router_order_resp`` in 123 s of processor time, against limits
       of 1,200 s of wall time), and M34 was proved in the ``.ci/run`` of
       commit ce7e09c.

       Neither corrupts data nor hangs: it concerns the time of the checks on
       a machine shared with other work.
   * - Stream control
     - Pacing is open loop. A node held by a full fail queue or by capture
       errors falls behind the controller's estimate, and its next packet
       waits at the hub's multicast input, where it can delay another stream
       on that hub.

       Neither corrupts data nor hangs: a late record costs a lost strobe,
       which the node counts, and the waiting packet moves on as soon as the
       held node frees a slot (``router_mcast_stall`` shows a held tree
       draining whole once its hub is released).
   * - Stream control
     - At divisor 2 a packet arrives about one packet time (19 cycles) before
       it is needed, so a packet that waits on the injection link behind more
       than one other packet arrives late. The smallest margin seen in
       ``stream_ctrl`` was 6 cycles.

       Neither corrupts data nor hangs: a late packet costs lost strobes, which
       the node counts, and no record is skipped.
   * - Stream control
     - The consumption estimate starts when a data packet is picked for
       injection, so a first packet that waits longer than later ones makes
       the later ones early by the difference.

       Neither corrupts data nor hangs: an early packet waits at the hub for a
       free slot, and a late one costs counted lost strobes.
   * - Stream control
     - Releasing a stream in error by writing its state word gives its tokens
       back while nodes it reached may still run until the abort marker
       arrives. A node still running the old stream answers the abort with a
       done response that carries the old stream number, so if that number
       has been opened again and admitted, the response counts for the new
       stream. The stream control chapter tells you to open another number
       in that case.

       Neither corrupts data nor hangs when the chapter's rule is kept: the
       abort marker reaches every tile ahead of any newer stream's setup
       marker (``stream_ctrl`` phase 12, ``top_abort_order_small``), and only
       a reopened number can take the late done response.
   * - Stream control
     - At most 15 rejected events of one stream wait in the controller, and
       up to two more can have been passed to egress and not yet taken. An
       OPEN rejected while 15 wait is counted in ``ERR_BAD_COMMAND`` only.

       Neither corrupts data nor hangs: the rejected OPEN takes no effect and
       is counted in ``ERR_BAD_COMMAND``, which the interface chapter names.
   * - Governor
     - The completion timeout takes a stream's state a cycle before it acts,
       so a stream whose state changes in that cycle is checked on its next
       turn, up to 64 cycles (4 in the small build) later than the chapter's
       70.

       Neither corrupts data nor hangs: the error comes at most one turn later,
       and the stream ends as before.
   * - Governor
     - A resume waits until the stream's paused event has left egress, so a
       tester that holds egress ``TREADY`` low keeps paused streams paused,
       and with them every queued stream.

       Neither corrupts data nor hangs: the streams resume as soon as the
       tester drains egress, and a tester that holds egress also gets no tester
       credits, so it cannot send stream data in any case.
       ``top_egress_hold_small`` holds three paused streams and a queued one
       for about 30,000 cycles with ``TREADY`` low, then drains egress, and
       sees them resume oldest first and every stream end as the model
       gives.
   * - Governor
     - The choice of the next stream to pause uses the totals of the previous
       cycle, so one stream more than needed can be paused. It is resumed
       once the decrease is over.

       Neither corrupts data nor hangs: the extra stream is paused and resumed
       once the decrease is over, which costs it time only.
       ``top_budget_one_pause_small`` and ``top_budget_release_pause_small``
       (61 decreases written one cycle apart around a stream's release)
       check that after every decrease each stream that fits is admitted
       again and every stream ends. An extra pause cannot be told from a
       needed one at the ports, and none was seen.
   * - Governor
     - A stream in error holds its weight until its tiles answer the abort,
       so a decrease that needs that weight is bounded only by the completion
       timeout and the abort answers.

       Neither corrupts data nor hangs: every node answers an abort in bounded
       time, because the MBIST engine reaches its finish state from every state
       within a bounded number of cycles and a scan stream ends at once.
       ``top_error_hold_small`` lowers the budget under a paused MBIST stream
       whose completion timeout then expires: its tiles answer the abort and
       the live budget takes the target 695 cycles after the write, within
       the 1,147-cycle bound that the test plan builds for this case from
       the stream control chapter's terms. Its error also returns its weight
       to the admitted total, so the pending decrease pauses other streams,
       which resume once it is over.
   * - Governor
     - A flagged stream whose aging count falls under ``AGE_LIMIT`` because
       the register was raised stays flagged until it fits the budget left or
       is admitted.

       Neither corrupts data nor hangs: a flagged stream is still examined and
       is admitted once it fits, so it only stops blocking younger streams
       later than it could.
   * - Governor
     - An admission that ages a stream holds the next round one cycle, so the
       aged stream is seen from the first pick of that round. A lower
       ``AGE_LIMIT`` written in the middle of a round takes effect from the
       next round only.

       Neither corrupts data nor hangs: the younger streams admitted in that
       round still fit the budget, and the aged stream blocks them from the
       next round on.
   * - Register file
     - A read by the other requester in the cycle after a write gets the
       written value by a bypass of each writable register. A new writable
       register needs its own bypass.

       Neither corrupts data nor hangs: ``regs_small`` and ``regs_large`` check
       a read by the other requester in the cycle after a write, and the risk
       is limited to a future register added without its bypass.
   * - Port bridge
     - Register packets wait for egress room in a 16-word queue. When reads
       fill it, the next register packet waits at ingress and holds the
       stream data behind it on the same port.

       Neither corrupts data nor hangs: the queue drains as egress room
       appears, which a tester that keeps egress drained provides, and the wait
       is the one the interface chapter states.
   * - Port bridge
     - The read timeout gives back the room of every outstanding read at once,
       also of reads that are only slow. Their data is then dropped and
       counted in ``ERR_EGRESS_DROP`` when egress is full, which the unit
       test checks. No top-level test waits out a read timeout.

       Neither corrupts data nor hangs under allowed sequences: the timeout
       acts only when a node never answers, which the interface chapter ties to
       a broken or unclocked node, and data dropped after it is counted in
       ``ERR_EGRESS_DROP``.
   * - Port bridge
     - Egress keeps one pooled count of reserved room, not one per read. Late
       data of a timed-out read that arrives while a newer read holds room
       takes that room, and the newer read's data can then find none and be
       dropped (counted). Found by reading, not run.

       Neither corrupts data nor hangs under allowed sequences: it needs a
       timed-out read, so a node that never answers, and the lost data is
       counted in ``ERR_EGRESS_DROP``.
   * - Port bridge
     - The specification does not fix the cycle in which the 1,048,576 quiet
       cycles start or the room comes back. The unit test's boundary case
       cannot tell a timeout one cycle early from the design's, which gives
       the room back after 1,048,577 quiet cycles.

       Neither corrupts data nor hangs: a one-cycle difference in a timeout
       that acts only on a node that never answers.
   * - Port bridge and response sink
     - Only reads reserve egress room. A write acknowledge that meets a full
       egress buffer is dropped and counted, as the specification states.

       Neither corrupts data nor hangs: the write itself is done, and the
       dropped acknowledge is counted in ``ERR_EGRESS_DROP`` as the interface
       chapter states.
   * - TAP
     - A start while an access is busy is ignored without a trace in the
       captured status. The TAP sees the end of a core reset four to five
       ``tck`` cycles late, so an access started in that window ends with the
       error bit.

       Neither corrupts data nor hangs: the TAP chapter asks you to check busy
       before a start, and an access in the window after a core reset ends with
       the error bit set.
   * - TAP
     - The unit test cannot reach a request that crosses into the core while
       a ``trst_n`` is still being synchronized there. Whether a TAP write
       that a core reset meets is done cannot be seen at the ports, because
       the reset returns its register to the reset value. In
       ``top_tap_core_reset_small`` every access that a core reset met after
       its start ended with the error bit, so the other outcome that the TAP
       chapter allows, an access that completes, was not seen.

       Neither corrupts data nor hangs: a reset of either side empties both
       sides of the request FIFO at once. ``top_tap_core_reset_small`` resets
       the core at five words of an injected packet and around the start of
       TAP accesses, and ``top_tap_trst_inject_small`` resets the TAP after
       one to six words while a stream runs. No word of a cut packet reaches
       the bridge, each cut is counted as the TAP chapter states, and the TAP,
       the injection path and the stream work on afterwards.
   * - TAP
     - The TAP's flops other than ``tdo`` and ``tdo_en`` keep their start
       values in simulation until their first ``tck`` edge when the reset is
       low from time 0. The testbenches hold the core reset low past that
       edge.

       Neither corrupts data nor hangs: it comes from a simulation that starts
       with the reset low, and the flops take their reset values at the first
       ``tck`` edge.
   * - Router
     - A hub that holds its multicast input stalls the whole multicast tree
       behind it, as ``router_mcast_stall`` shows.

       Neither corrupts data nor hangs: ``router_mcast_stall`` holds one hub,
       then releases it and checks that every packet is delivered whole.
   * - Router
     - A multicast head whose route has no branch is dropped. The XY tree
       never sends one, so the router order proof leaves it out.

       Neither corrupts data nor hangs in the two builds: ingress rejects
       rectangles outside the build and unordered ones, so every router that
       the XY tree reaches has a branch. ``top_rect_edges_small`` and
       ``top_rect_edges_large`` send writes, commands and scan data with
       rectangles outside the build (small build only, because the large
       build's coordinates cannot leave it) and unordered ones, each dropped
       and counted, and rectangles at every corner and edge, each reaching
       exactly its tiles.
   * - Port bridge
     - The specification does not say which counter counts a rectangle that
       is both outside the build and unordered. The design counts it in
       ``ERR_BAD_COORD``, and ``top_rect_edges_small`` accepts either counter
       as long as the two grow by exactly one.

       Neither corrupts data nor hangs: the packet is dropped and counted
       once.
   * - Router
     - ``router_mcast_rate`` cannot tell a 12-flit multicast VC from the
       13-flit one at the 5-cycle credit loop, because 12 already carries
       back-to-back 8-flit packets. ``router_unicast_rate`` does see a
       unicast VC one flit short.

       Neither corrupts data nor hangs: it limits what one test can see, and a
       shorter VC would cost throughput, not data.
   * - Hub
     - A response head that reaches an idle merge is taken one cycle after it
       is offered, because the merge picks a cycle ahead.

       Neither corrupts data nor hangs: it adds one cycle of latency.
   * - Test node
     - Ingress writes the offered word into every free slot whether or not
       the flit is taken, so a slot's words are meaningful only once it is
       full. Every present consumer checks that first.

       Neither corrupts data nor hangs: a slot's words are used only once it is
       full, which rests on reading the slot consumers and on the ``node``
       test's packets of every length.
   * - Test node
     - Two markers in a row inside a stream pass the single control slot one
       after the other. A pause and resume pair loses no strobe, but another
       pair (an unknown kind, or a resume outside a pause) can cost strobes
       at small divisors.

       Neither corrupts data nor hangs: the strobes lost are counted, and the
       controller sends neither an unknown kind nor a resume outside a pause.
   * - Test node
     - An acknowledge that arrives after its handshake was released by the
       capture timeout, or across a node reset, can be taken for the next
       request, because nothing is left that marks it as late.

       Neither corrupts data nor hangs under allowed settings: the release
       comes ``CAPTURE_TIMEOUT`` cycles after the request fell, so only a
       clock controller slower than the programmed timeout reaches it, and
       the release has then counted a capture error that the tester sees.
   * - Test node
     - With ``CAPTURE_TIMEOUT`` at 0 a handshake is never released, so a
       clock controller that never answers keeps its node's clock running
       until a reset, and every later window of that node counts a capture
       error.

       Neither corrupts data nor hangs: every such window is counted, and
       the done response does not wait for the handshake when the timeout is
       0.
   * - Test node
     - ``CAPTURE_PERIOD`` resets to 1, so a window must be one cycle longer
       than the acknowledge path to capture in every pattern from reset.

       Neither corrupts data nor hangs: an acknowledge that misses its window
       is counted and logged as a capture error, which the ``node`` case "after
       reset with the reset capture period" runs.
   * - Test node
     - An abort marker cuts a scan stream once it is in the control slot. A
       pause marker waiting there keeps the abort out until after the pause.
       ``top_scan_abort_small`` checks the release, not how many records
       were shifted, which the chapters only bound.

       Neither corrupts data nor hangs: the node answers the pause and then
       takes the abort, which ends a paused scan stream at once, and
       ``top_scan_abort_small`` checks that the stream is released.
   * - Test node
     - A register packet behind a scan stream's end marker can be served
       before the stream ends, so node counters read right after the end
       marker can belong to a stream still running. Read them after the done
       event.

       Neither corrupts data nor hangs: the interface chapter leaves a register
       read during a stream in no fixed order against its data, and the
       counters are final at the done event.
   * - Test node
     - Fill bits are told from records by their place only. With a shift
       count above 0 a last pattern cut short in fewer than 32 bits and fewer
       than S x R bits is dropped, and a late packet at the start of a
       pattern whose bits come from the end of a packet's last word loses
       slots.

       Neither corrupts data nor hangs: the node chapter states which fill and
       cut-short bits are shifted or dropped, and a slot that waits is a
       counted lost strobe, as the ``node`` case "fill" checks.
   * - Test node
     - The done response of an aborted MBIST stream waits for the engine's
       done pulse, so an engine that never answers an abort holds its stream
       until a node reset.

       Neither corrupts data nor hangs under allowed sequences: the engine
       leaves every state within a bounded number of cycles and goes to its
       finish state on an abort, so only a fault in the node keeps the done
       pulse away. This rests on the engine's state machine, and
       ``top_mbist_abort_small`` and ``top_mbist_abort_large`` see every done
       response of their aborted streams.
   * - MBIST
     - A core reset during the read-back leaves the chain rotated until the
       boot reloads it.

       Neither corrupts data nor hangs: every core reset starts the repair
       boot, which loads every chain again before any stream is admitted.
   * - MBIST
     - ``repair_si`` is driven from ``repair_so`` through one multiplexer
       during the read-back, a path that must be timed as a tile-to-tile
       path. ``mbist_busy`` stays high while the engine is paused, so the
       node clock keeps running.

       Neither corrupts data nor hangs: the path is a timing constraint, and
       the running clock costs power only.
   * - Redundancy analysis
     - Row and column values are written into free entries and slots whether
       or not the fail is placed. Only valid entries and slots hold meaningful
       values, and every reader keeps to that.

       Neither corrupts data nor hangs: ``ra`` compares the CAM state with its
       model after every memory, and ``ra_props`` proves the analysis against
       exhaustive search.
   * - Fuse programmer
     - The two length copies catch any single cut pulse or weak bit. Two
       faults on the same bit of both copies (a bit that stays 0 in both, or
       a weak bit in both with a reset during its retry pulse) leave equal
       copies of a wrong length, which the next walk follows.

       Outside allowed sequences: it needs two faults in the fuse array on the
       same bit.
   * - Fuse programmer
     - The specification does not say whether a start with only zero repair
       fields while appends are blocked answers as refused or as empty, nor
       what ``PROG_NEXT_FREE`` reads while blocked. ``top_length_cut_small``
       runs MBIST before each refused start and leaves ``PROG_NEXT_FREE``
       unchecked there.

       Neither corrupts data nor hangs: either answer ends the start without
       programming a bit, as ``top_length_cut_small`` shows for the refused
       starts it makes.
   * - Fuse programmer
     - A session whose length cannot be programmed is cut off like one lost
       to a power failure, and appends are then refused. ``FUSE_RETRY_LIMIT``
       counts verify rounds per word, not pulses per bit.

       Outside allowed sequences: it needs a fuse bit that cannot be
       programmed, and the walk then stops and flags ``STATUS.boot_truncated``
       as specified.
   * - Fuse programmer
     - Token words are programmed as the encoder produces them, so only a dry
       run measures the encoder alone.

       Neither corrupts data nor hangs: it limits a measurement only.
   * - Repair compressor
     - A tile that answers the check pass and stops answering in the
       programming pass leaves an uncommitted session with its start marker,
       its token words so far and its length in the array. A session that
       does not fit the array also leaves its words (cause 3), which the
       check pass could catch but the chapter does not ask for. Signatures
       are read twice, so a field that a concurrent MBIST changes between
       the passes is programmed as the second pass reads it.
       ``PROG_TOKEN_BITS`` stops at 0xffff.

       Neither corrupts data nor hangs: the session is uncommitted, so every
       boot walk skips it by its length, and ``PROG_STATUS`` gives the cause.
       A tile that never answers times out in the check pass and leaves the
       array untouched (``fuse_prog_small``, ``top_signature_timeout_small``).
   * - Fuse reader
     - A stream that passes the CRC but is malformed is decoded without a
       flag. Only a CRC collision reaches this.

       Outside allowed sequences: the programmer verifies every word it writes,
       so only a fault in the fuse array can change a committed session.
   * - Fuse reader
     - The decoder takes one token a cycle, so an image where every tile is
       repaired heavily would be paced by the decoder. A session that is
       neither the first to hold a tile nor the last is merged at two cycles
       a record.

       Neither corrupts data nor hangs: it affects boot time only, which
       ``top_target_one_large`` and ``top_target_two_large`` measure.
   * - Fuse reader
     - The reader ignores tile mask bits above the build's last tile, which
       the encoder never sets.

       Neither corrupts data nor hangs: the encoder never sets them, so only a
       fault in the fuse array could.
   * - Top-level testbench
     - The node and the tile core run as Verilator libraries whose wrappers
       treat every output as combinational from every input. Their UNOPTFLAT
       waivers would hide a real loop through a node in these builds, which
       ``make elab`` still catches. The node library starts from zero.

       Neither corrupts data nor hangs: it concerns the testbench, and ``make
       elab`` checks the design for loops.
   * - Top-level testbench
     - No port sequence sends a repair packet to a tile while its MBIST
       runs, because repair packets come only from the distributor before
       admission opens, and no port withholds a node's answer.
       ``top_repair_during_mbist_small`` and ``top_signature_timeout_small``
       therefore force signals inside the design (the distributor's injection
       port, a node's response link), and run in the four-state simulator
       only, because Verilator cannot force into the node library.

       Neither corrupts data nor hangs: it concerns the testbench, and the
       ``node`` and ``fuse_prog`` unit tests reach the same cases at their
       ports.
   * - Top-level testbench
     - When ``trst_n`` is low from the start of a run, the retimed TAP reset
       in the controller keeps its start value until the first ``tck`` edge,
       because its flop sees no falling edge. The top-level testbench gives
       both reset pins a falling edge 1 ns into the run, and the TAP checkers
       skip the first ``tck`` edge.

       Neither corrupts data nor hangs: a real flop is cleared while its
       clear input is low, so this is a property of the simulation only.
   * - Top-level testbench
     - The SRAM model keeps its contents through a core reset.

       Neither corrupts data nor hangs: the interface chapter gave
       ``mem_rdata`` the cycle after ``mem_read``, a cycle earlier than the
       node samples it, so a tile SRAM built to it would have reported each
       fail of an ascending single-read element at the row before. The
       interface chapter now gives the sampling of the MBIST chapter and the
       engine (end of the second cycle after ``mem_read``), which the SRAM
       model follows.
   * - Top-level testbench
     - Of the boot tests only ``top_length_cut_small`` checks
       ``STATUS.boot_truncated`` and the reader's walk registers. None checks
       ``STATUS.boot_bad_session`` or ``MERGE_FLAGS``, and there is no large
       build variant of ``top_length_cut_small``.

       Neither corrupts data nor hangs: it is a gap in the top-level checks,
       and the ``fuse_reader`` cases check the bad-session and merge flags
       against their expected values.
   * - Top-level testbench
     - ``top_length_cut_small`` counts 410,187 checks under Verilator and
       410,172 in the four-state simulator on the same case. The difference
       was not looked into.

       Neither corrupts data nor hangs: both runs pass, and the counts are the
       testbench's own.
   * - Top-level testbench
     - The budget polls sample about every 12 cycles, so the per-cycle
       invariant rests on the governor's checker. The decrease bound is
       checked at six write times of one stream mix, with B computed by the
       model from ``FAIL_LIMIT`` (3, and 0 in the quiet case) and no stream
       closed during the windows. Its terms cover only the streams that must
       pause, so a decrease in which the governor pauses one stream more than
       needed could exceed it, which no test has shown.

       Neither corrupts data nor hangs: it limits the testbench's view, and the
       governor's checker asserts the invariant every cycle.
   * - Top-level testbench
     - After a core reset the first TAP register access has its Update-DR at
       the second ``tck`` edge, the earliest from Pause-DR. An access at the
       first edge and an injection push in the first ``tck`` cycle are not
       made. ``top_reset_open_small`` and ``top_reset_open_large`` cannot
       show the governor's first-cycle change, because an OPEN reaches the
       governor no earlier than the second cycle after reset, so the
       governor unit test covers it.

       Neither corrupts data nor hangs: it is a gap in the top-level tests
       only, and the governor unit test makes the first-cycle change.
   * - Top-level testbench
     - ``top_budget_utilization_large`` checks strobe counts and stream
       windows, not the order of streams at a shared tile, which the model
       does not predict. ``top_random_mix_small`` and
       ``top_random_mix_large`` check only what is free of order and make no
       reset, harvest or TAP reset.

       Neither corrupts data nor hangs: the order at a shared tile is free by
       the specification, and the tests check every result that does not depend
       on it.
   * - Top-level testbench
     - The simulator reported an internal fault in ``top_program_small``,
       ``top_prog_faults_small`` and ``top_mbist_large`` and reran in a
       plainer form, which doubles their time. The cause was not found.

       Neither corrupts data nor hangs: the fault is in the simulator, and the
       tests pass in the plainer form.
   * - Diagnosis runs
     - kyupy's schedule gives the faulty core one idle cycle between strobes,
       so a fault that acts in every idle cycle is predicted wrongly. The
       faults sit on generic gates before mapping, because kyupy has no ASAP7
       cell table, and are forced from the start of their stream.

       Neither corrupts data nor hangs: it concerns the diagnosis model, not
       the design.
   * - Diagnosis runs
     - The netlist tile (2, 1) is named in both the top-level testbench and
       the case generator. kyupy 0.0.5 uses Numba only for fault simulation
       without a fault callback, and the diagnosis model injects every fault
       through one, so Numba is not installed (the subset took 185 s of
       processor time without it and 228 s with it).

       Neither corrupts data nor hangs: it concerns the diagnosis set-up, not
       the design.
   * - Mutant runner
     - The build check of a mutant elaborates its test's top and file list,
       but slang refuses ``tb_fuse_reader`` (a module header with a package
       import and no port list), so for M44 to M47 it elaborates the RTL
       files of the list only. Several rows' line fields are stale, and the
       runner follows their old text, which stands once in its file.

       Neither corrupts data nor hangs: it concerns the mutant runner, not the
       design.
   * - Timing constraints
     - The router position ports of the cluster tile are a false path,
       because ``fz_mesh`` ties them to constants. Before placement, paths
       through the reset pins of a block model are cut as well, because the
       reset is not buffered until layout, and a latch's time borrowing in a
       block model is reduced to a setup check at the falling edge.

       Neither corrupts data nor hangs: the ports are constants, and the reset
       paths are timed once the layout has buffered the reset.
   * - Timing constraints
     - A block's core ports keep 100 ps of their budget for the top's buffer
       and wire from the chip port and for the spread of the top's clock at
       the block's clock pin. In a trial layout of the small build these took
       165 ps on the worst chip input into the controller, so the small top
       meets setup (+25.0 ps at WC on ``psel``) through the controller's own
       slack on those inputs, not by the budget alone. A larger allowance has
       not been laid out.

       Neither corrupts data nor hangs: the small top is timed whole and
       meets, so the chip ports hold their budgets in this layout. A new
       layout must be timed whole again.
   * - Bound checkers
     - Assertions about outputs during reset start at the second clock edge
       of a reset, because a simulation that starts with the reset low gives
       the flops no reset event before the first edge. Under Verilator the
       top-level testbench checks no assertion at the first clock edge of a
       run: a block's reset retiming flop whose input starts low keeps its
       random start value until that edge, so its block's checkers would
       check a random state there.

       Neither corrupts data nor hangs: it concerns when the checkers start,
       not the design.
