Design review
=============

The plan was reviewed twice before its logic was written, and a change to
closed-loop pacing once more, each time by readers who had only the
requirements and the plan. They worked concrete cases
through it and reported the faults they could show. The tables below keep each
failing case, its severity, the fix that went into the plan and the test or run
that covers it.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Four tile types at quarter rate need 24 payload bits per cycle. An
       8-flit cut-through multicast buffer with a 4-cycle credit loop lets a
       packet leave only every 11 cycles, so about 15% of strobes are lost.
     - high
     - Multicast buffers hold one packet plus the credit loop at router
       inputs, at the hub input and in the injection credit count (12 flits,
       and 13 since credits leave each block from a register and the loop
       takes 5 cycles).
     - ``router_mcast_rate`` (back-to-back 8-flit packets through a chain of
       routers, 512 flits in 512 cycles at every Local port), ``hub_large``
       and ``hub_small`` (512 flits in 512 cycles), and the four-type
       continuity measurement ``top_continuity_large``.
   * - R2
     - Repairs split over two sessions re-encode every tile, so the image
       reaches about 21,300 bits and boot about 12,300 cycles.
     - high
     - A session carries a tile mask and only the tiles it changes. The
       distributor fills absent tiles from the merge RAM or with zeros.
     - The image size is covered at unit level by ``fuse_prog_large``: the 3%
       case programs 7,648 bits in one session and 8,256 bits as 2% and 1%
       sessions. The distributor's zero fill for a blank array is covered by
       ``top_boot_small`` and ``top_boot_large``.
       ``fuse_reader_two_small`` and ``fuse_reader_two_large`` (the second
       session carries only the tiles it changes, absent tiles come from the
       merge RAM or are zero), ``fuse_reader_budget_two_large`` (image size
       and reset release to repair-done for 2% then 1%, from images the
       reference model writes), ``top_boot_two_small``,
       ``top_boot_two_large`` and ``top_target_two_large`` at the top level
       from model-made images, and ``top_target_prog_two_large`` from images
       the compressor programs.
   * - R3
     - The budget is lowered from 100 to 60 with weight 100 admitted. The
       paused stream keeps shifting while the plan has already counted it out,
       and choosing the pause set in one cycle needs a 64-operand sum.
     - high
     - Two-phase decrease: the target is pending, streams pause youngest first
       one per cycle, and the live budget takes the target only when admitted
       plus pausing fits. The invariant is admitted plus pausing at or under
       the live budget.
     - ``governor_small`` and ``governor_large`` (phase 6: three admitted
       streams, youngest first and one per cycle, live budget kept until
       admitted plus pausing fit, the governor's share of the bound
       measured). The invariant is an assertion in the governor's checker in
       every test, and a property in ``make formal`` (see the known issues
       for its state). At the top level, ``top_budget_pause_large`` and
       ``top_budget_pause_small`` lower the budget mid-pattern under three
       admitted streams, pause the youngest and then the next, and resume
       them in age order with scan data, fail entries and done counts as in
       an unpaused run and no lost strobe. ``top_budget_decrease_large``
       measures the time from the write to the live budget taking the target
       against the bound of the stream control chapter, with its response
       term computed from ``FAIL_LIMIT`` and the tile sets of the run, and
       ``top_budget_decrease_quiet_large`` with ``FAIL_LIMIT`` 0.
   * - R4
     - Stage 1 chained credit compares, two arbiters and a multicast AND before
       a combinational credit output. Adding a stage would make the credit
       loop 5 cycles and cut every VC's throughput.
     - medium
     - Requests and credit-sufficient flags are precomputed from registered
       state. Any stage added inside the loop comes with deeper buffers.
     - ``router_unicast_rate`` (512 response flits in 512 cycles on the one
       response VC) and ``router_mcast_rate``. The router checkers compare
       every registered request with the request of the registered state in
       each router test. Synthesis of the cluster tile with ``make synth``,
       see the known issues for its slack. The router has not been timed on
       its own.
   * - R5
     - An aged stream blocks younger ones but needs a row held by a younger
       paused stream, which cannot resume, so nothing moves.
     - high
     - Paused streams resume before queued ones. A stream over the live
       budget or blocked by a paused stream's tiles never blocks younger
       streams and is flagged. The completion timeout runs only when nothing
       is left to inject.
     - ``governor_small`` and ``governor_large`` (phase 7 replays the case:
       the aged stream is flagged while the younger stream is paused over
       the budget, the paused stream resumes before it, and it then blocks a
       younger stream until it fits). The stream protocol model finds this
       deadlock when the rule is taken out. The timeout rule is covered by
       phases 3 and 9. At the top level, ``top_budget_aged_small`` replays
       it with an aging limit of 1: the aged stream is flagged while the
       younger stream is paused, a still younger stream is admitted past it,
       and the paused stream resumes and finishes before the aged stream is
       admitted.
   * - R6
     - The budget is lowered during an MBIST stream or during the last packets
       of a scan stream. The pause answer comes at once while the engine keeps
       running uncharged, or the engine halts and nothing restarts it.
     - high
     - The MBIST engine halts at an operation boundary on a pause marker, every
       resume sends a resume marker, and a scan stream whose end marker is out
       is not paused.
     - Node side: ``node`` (a pause marker passed to the engine and
       answered at its boundary, resume, a pause after the end marker, and an
       abort, against a forced engine).
       Controller side: ``governor_small`` and ``governor_large`` (phase 7:
       a scan stream with its end marker out stays charged and is not
       paused; phase 8: an MBIST stream paused after its end marker and
       resumed) and ``stream_ctrl`` (phase 10: no pause marker after a scan
       end marker, pause and resume markers of an MBIST stream). At the top
       level, ``top_budget_end_out_small`` lowers the budget after a scan
       stream's end marker has left (no pause, charged and the decrease
       pending until done), and ``top_budget_mbist_pause_small`` pauses and
       resumes an MBIST stream and compares the signatures and done counts
       with an unpaused run (see the known issues for its result).
       Engine side: ``mbist`` (a pause at a random operation, the paused
       answer, an idle port while paused and the same fail map after the
       resume).
   * - R7
     - A fuse session aborts after its start marker. Its header has no length,
       the boot walk stops there and every later session is lost.
     - high
     - An aborted session still gets its length. A marker without a length is
       flagged and blocks further appends.
     - ``fuse_prog_large`` and ``fuse_prog_small``: a stuck bit exhausts the
       retries after the start marker, the session gets its length, a good
       session follows and a boot walk written from the specification skips
       the first and reaches past the second. A reset in mid-programming
       leaves a marker without a length, and the next start is refused.
       ``fuse_reader_aborted_small`` and ``fuse_reader_aborted_large`` (an
       uncommitted session with its length is skipped and the later session
       loads), ``fuse_reader_cutoff_small`` and ``fuse_reader_cutoff_large``
       (a marker without a length ends the walk, sets ``boot_truncated`` and
       blocks appends). At the top level ``top_boot_walk_small`` walks past an
       uncommitted session, and ``top_prog_faults_small`` programs a session
       that aborts on a stuck bit and boots the good session behind it.
   * - R8
     - The tester reads a signature before programming, the read clears it and
       the session commits without the repairs.
     - high
     - Signature reads do not clear. The next MBIST clears.
     - At unit level by ``mbist`` (every run reads the signature twice and
       checks it unchanged, and checks that the next start clears it), and at
       the top level by ``top_mbist_small`` and ``top_mbist_large`` (signatures
       read twice) and ``top_program_small`` and ``top_program_large``
       (signatures read twice, then compressed, programmed and booted).
   * - R9
     - A blank fuse array, or a stream opened in the first cycle after reset,
       finds the tile table's type column empty, so the stream is admitted
       with weight 0 and overlapping streams mix records in the same nodes.
     - high
     - The distributor loads every tile, so every node reports its type, and
       admission waits for repair-done after every core reset.
     - ``governor_small`` and ``governor_large`` (a stream opened in the first
       cycle after reset waits for repair-done), ``top_boot_small``,
       ``top_boot_large`` and ``top_reset_small``, ``top_reset_open_small``
       and ``top_reset_open_large`` (a stream of one tile type opened in the
       first cycle after the core reset, queued until repair-done and charged
       the weight of its tile set), ``fuse_reader_blank_small`` and
       ``fuse_reader_blank_large`` (every tile loaded with zeros from a blank
       array).
   * - R10
     - A memory repaired earlier with both spare rows gets one new fail.
       Redundancy analysis picks a third row and the boot merge flags the
       memory although two column spares were free.
     - high
     - The node reads the repair chain back before MBIST and redundancy
       analysis counts those spares as used. Memory models apply loaded
       repairs.
     - At unit level by ``mbist``: memory 4 of the directed runs has both rows
       used in the chain and gets one new fail, which takes a column spare, and
       memory 5 has every spare used and is unrepairable. At the top level by
       ``top_repaired_mbist_small`` and ``top_repaired_mbist_large`` after a
       boot that loaded the repairs from the fuse path.
   * - R11
     - The tester holds egress TREADY low. Fail entries and read data are
       dropped while nodes believe logging is lossless, and the read never
       returns.
     - high
     - Register reads reserve egress room before injection and wait for it
       off the ingress path, so stream data passes them. A read that is never
       answered gives its room back after 1,048,576 cycles. Fail drops are
       counted globally and per stream. The lossless claim covers the mesh
       only.
     - ``top_backpressure_small``, ``port_bridge_large``,
       ``port_bridge_small`` (stream data past a waiting read, the timeout)
       and ``resp_sink``.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - An MBIST stream covers a tile that has already finished or is
       harvested. The budget is lowered, the finished tile never answers the
       pause marker, and the stream is never paused or resumed.
     - high
     - A pausing stream becomes paused when every tile has sent its done
       response or answered the marker. Finished nodes ignore pause and resume
       markers, and harvested nodes answer pause markers.
     - Node side: ``node`` (pause and resume markers to a node that has
       finished its stream or has just taken its end marker draw no response,
       and a harvested node answers pause markers of scan and MBIST streams
       within 12 cycles).
       Controller side: ``governor_small`` and ``governor_large`` (phase 8:
       an MBIST stream with one tile that sent done before the pause, one that
       sends done after it, a harvested tile and a running tile becomes paused
       exactly when the last of them has answered). Engine side: ``mbist``
       (a finished engine ignores a pause and a resume marker). At the top
       level, ``top_budget_mbist_pause_small`` pauses an MBIST stream with
       one tile finished, one harvested and two running (see the known
       issues for its result).
   * - S2
     - An MBIST stream outlives its completion timeout. Its tokens and tiles
       are released while the engines still run, and late done responses are
       counted for a reopened stream.
     - high
     - On timeout the stream is marked error and an abort marker is sent. Its
       tokens, tiles and number stay held until every tile has answered or a
       core reset.
     - ``governor_small`` and ``governor_large`` (phase 5, and phase 9 for a
       stream that times out while pausing) and ``stream_ctrl`` (phase 7,
       which failed on the earlier design). At the top level,
       ``top_mbist_abort_small`` and ``top_mbist_abort_large`` time out an
       MBIST stream mid-run and reopen it. They fail, see the known issues.
   * - S3
     - A slow and a fast stream share a hub. With a three-packet lead the slow
       stream's third packet waits at the hub's multicast input behind its
       own full slots, and the fast stream loses about 200 strobes per slow
       packet.
     - high
     - A packet is injected only when its node slot frees, so at most two
       packets run ahead of consumption, and the pacing counts capture
       windows.
     - ``stream_ctrl`` (phase 8, which failed on the earlier design),
       ``top_shared_hub_large`` and ``top_shared_hub_variant_large`` (no
       lost strobe, capture windows that capture from reset and no capture
       error).
   * - S4
     - A marginal fuse bit misaligns the token stream of the last session,
       which is loaded into the tiles before its CRC is read.
     - high
     - The boot walk reads every committed session whole and checks its CRC
       before decoding. A bad session is excluded and flagged.
     - ``fuse_reader_bad_crc_small`` and ``fuse_reader_bad_crc_large`` (a
       flipped token flag bit in the last session, no repair flit before every
       CRC is checked, the first session still loads),
       ``fuse_reader_bad_first_small`` and ``fuse_reader_bad_first_large``.
   * - S5
     - Capture offsets count from each node's own window, so a node delayed by
       fail-queue holds or by mesh distance captures in the same cycle as a
       node with another offset.
     - high
     - Every node counts cycles from reset release, and a capture request
       rises when that count modulo the capture period equals the offset.
     - ``node`` (two-node stagger cases, which failed on the earlier design,
       and streams after each reset at the reset capture period) and the
       node checker's phase assertion. The window-relative rule is removed
       and ``CAPTURE_PERIOD`` resets to a 2-cycle period, so the global phase
       is the only rule from reset.
   * - S6
     - Clearing a 4,096-record merge RAM at reset takes 4,096 cycles, which
       pushes a two-session boot past 12,000 cycles.
     - medium
     - One valid bit per tile replaces the clear. A tile reads zero until a
       session writes all its records.
     - ``fuse_reader_budget_two_large`` (two-session 3% boot in 8,784 cycles),
       and every ``fuse_reader`` test, which starts the merge RAM from random
       contents under ``make test``.

Review of closed-loop pacing
----------------------------

The change added lag reports from the nodes, each giving the cycles a node's
slots had been held by its full fail queue, and delayed every stream's pacing
model by the largest lag reported for it. The cases assume the large build with
four tile types of 64 tiles, one of each type per hub, compare records at
divisor 4 (a packet time of 37.3 cycles) and the heavy-fail case of
``top_continuity_heavy_large``. P3 to P9 were fixed in the change and the
fixes passed their unit tests. The whole loop was then measured, did not meet
the target, cost strobes in ``top_budget_aged_small``, and was removed, so
pacing is open loop again (see the known issues).

.. list-table::
   :header-rows: 1
   :widths: 4 46 8 42

   * - Ref
     - Failing case
     - Severity
     - Outcome
   * - P1
     - Half of a type's tiles fail in even patterns and half in odd ones.
       The second half is starved by the stall for the first half's holds and
       then held itself, but its lag never passes the largest reported lag,
       so its packets arrive up to 4,126 cycles early and fill the hubs.
     - high
     - Not fixed (hold-level reports were needed). Loop removed.
   * - P2
     - A stream's first packet waits 100 cycles on the link. The node counts
       no hold, so every later packet of the stream waits at the hub's shared
       input.
     - high
     - Not fixed (hub wait reports were needed). Loop removed.
   * - P3
     - In the heavy case a node's 16-bit lag saturates during pattern 8.
     - high
     - Fixed with 32-bit lags. Loop removed.
   * - P4
     - Under the heavy case's fail traffic a report waits behind about 500
       response flits, so packets leave early before the first report.
     - high
     - Reports were sent ahead of fail entries in the node. The mesh part
       stayed, and ``top_continuity_heavy_large`` still lost about 91% on
       the other types. Loop removed.
   * - P5
     - The lag and the stall carried over a pause, so the model stalled for
       nodes already back in step after a resume.
     - high
     - Fixed with a clear at resume and a resume epoch. Loop removed.
   * - P6
     - A tile failing on every slot sends a report per packet for ever.
     - high
     - Fixed with reports at half-packet steps. Loop removed.
   * - P7
     - The node's estimate carried a packet of holds that never happen.
     - high
     - Fixed by reporting the lag itself. Loop removed.
   * - P8
     - A late report of a stream released from ERROR sets the lag of the
       stream number's next life.
     - low
     - Fixed with a setup epoch. Loop removed.
   * - P9
     - The stated report latency left out three terms.
     - low
     - Restated. Loop removed.

Review of the merged design
---------------------------

Once every unit ran at the top level, the merged design was read again
against the requirements, the house rules and the synthesis reports. The
faults below came from that reading and from the timing runs.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - M1
     - ``fz_governor.sv`` held about 650 lines of logic, past the rule that
       splits a module at about 600.
     - low
     - The pause, paused and resume picks, the release picks, the
       completion timeout, the totals and the weight queue are modules of
       their own, each with its bound checker. ``fz_node_shifter.sv`` (704
       lines, about 230 of them ports and declarations) was read the same
       way and stays whole.
     - ``governor_small``, ``governor_large`` and
       ``top_budget_utilization_large``, whose logs matched those of the
       unsplit design line for line, the other top-level budget tests, and
       the governor proofs on the split design.
   * - M2
     - An OPEN in the first cycle after a core reset met a weight queue that
       refused a push until its first clock edge, so the stream was queued
       but never weighed.
     - high
     - The queue takes a push from the first cycle, and the checker asserts
       that it takes every OPEN.
     - ``governor_small`` and ``governor_large`` (phase 13, an OPEN in the
       cycle the reset ends, which fails on the old queue). At the top level
       ``top_reset_open_small`` and ``top_reset_open_large`` send an OPEN in
       the first cycle that the port takes, which reaches the governor a
       cycle later, so they pass on the old queue too.
   * - M3
     - The decrease bound counted no other response traffic, so a pause
       behind another stream's fail entries took 890 cycles against a bound
       of 567.
     - medium
     - The bound gains a term B for the response flits that can reach the
       sink ahead of the last paused response, bounded from the settings
       that the tester controls (``FAIL_LIMIT``, the open streams' tile sets,
       the streams closed and the register packets sent).
     - ``top_budget_decrease_large`` (checks each decrease against the bound
       with B from the settings of the run), ``top_budget_decrease_quiet_large``.
   * - M4
     - The shared-hub cases used 10-cycle capture windows against a 9-cycle
       acknowledge, so most windows counted capture errors, and the tests did
       not read those counts.
     - low
     - The windows are 11 cycles, which capture from reset, and the tests
       check the fail, overflow and capture error counts.
     - ``top_shared_hub_large``, ``top_shared_hub_variant_large``.
   * - M5
     - A credit left a cluster tile combinationally from the stage 1 grant
       and entered the neighbour's room flags, so a path across two tiles
       had no constraint as one.
     - high
     - Every credit leaves its router, hub or the response sink from a
       flop. The credit loop is 5 cycles and the VCs hold 5 flits (13 for
       multicast). The link ports get launch, wire and capture budgets that
       add up to the period.
     - ``router_unicast_rate``, ``router_mcast_rate`` and ``hub_large`` (1.00
       flit per cycle), and the two-tile block of ``make synth-block
       FZ_BLOCK=pair`` timed with ``syn/pair_links.tcl``.
   * - M6
     - With the node's tile coordinates as ports tied at the cluster tile,
       synthesis kept the coordinate bits of the response header as flops
       with logic in every node, also where a bit is constant zero.
     - low
     - The coordinates are inserted into the header as it leaves the node,
       after the register, and stay ports for the node's Verilator library.
     - ``make synth-block FZ_BLOCK=cluster`` (no coordinate bit of
       ``u_resp.header_q`` left in the netlist), ``node`` and the top-level
       tests.

   * - M7
     - The pause, paused, resume and release picks each carried their own
       copy of the one-hot to stream number and one-hot weight functions,
       and the fuse programmer and the session walk each had a CRC-32 word
       function.
     - low
     - The three functions sit once in ``fz_pkg`` (``onehot_stream``,
       ``onehot_weight`` and ``fuse_crc_word``), and the admission pick and
       the grant encoders of stream control use them too. The governor's weight queue
       stays a module of its own beside ``fz_fifo``, because it must take an
       OPEN in the first cycle after reset, while ``fz_fifo`` keeps its
       handshake closed in reset and until the first edge after it, as its
       bound checker asserts for every other FIFO.
     - ``governor_small``, ``governor_large``, ``stream_ctrl``, the fuse
       programmer and reader tests, the governor proofs, and the top-level
       budget and repair boot tests.
   * - M8
     - Two pairs of proof harnesses repeated each other: the LZ decoder
       harness and the round trip harness, and the router flit order
       harness and the router credit harness.
     - low
     - One harness each. A parameter selects the free token stream of the
       decoder proof (``FREE_STREAM``) and the watched packet of the order
       proofs (``WATCH_PACKET``), and every property, assumption and depth
       is kept.
     - The LZ and router proofs of ``make formal`` at their former depths,
       and the ``lz_roundtrip`` and ``router_order`` simulations, whose
       counts match those of the former harnesses.
   * - M9
     - The link port budgets counted the clock tree on the launching side
       only, so after layout the cluster tile's link outputs missed setup by
       79.9 ps and the controller's by 182.7 ps, although the capturing
       flop of the neighbour sits behind an equal tree.
     - medium
     - The link ports are timed on a virtual clock whose source latency
       (300 ps) stands for the neighbour's tree at the slow corner, and the
       link minimum delays are moved by the fast corner's shorter tree. The
       launch, wire and capture budgets still add up to one period.
     - ``make pnr`` of the four blocks (link outputs at +155 ps to +236 ps
       at WC), and the two-tile block of ``make synth-block FZ_BLOCK=pair``
       timed with ``syn/pair_links.tcl``.

Review of the release
---------------------

Before the release the layout, equivalence and CI results were read again
against the requirements. The faults below came from that reading.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - The cluster tile took its router position as parameters, and the
       laid-out tile sat at (0,0), where the constants remove the West and
       South unicast compares and every edge test. Its timing and area did
       not stand for an interior tile, and every position was a module of
       its own in the large build.
     - medium
     - The router and hub take the position from input ports that
       ``fz_mesh`` ties to constants. The hub forms its node coordinates and
       the router its tile bounds and edge flags from them, so one tile
       serves every position.
     - Every router, hub, mesh and top-level test, the router and 2 x 2
       mesh proofs with the ports bound to the proved positions, and ``make
       pnr`` of the cluster tile.
   * - T2
     - A core reset that cut the program pulse of a length bit left a
       length that the next boot walk followed into token data.
     - high
     - The header holds the length twice, both copies are written before
       the commit bit, and the walk treats copies that differ as a session
       that lost its length: it stops, flags the session and refuses
       appends.
     - ``top_length_cut_small`` (a reset in the pulse of every length and
       copy bit, the cut bit read back as 0 and as 1, then the boot),
       ``fuse_prog_small`` and ``fuse_prog_large`` (the same at unit level),
       ``fuse_reader_copies_small`` and ``fuse_reader_copies_large``.
   * - T3
     - Read data that arrived after the read timeout had given its egress
       room back was dropped without a count when egress was full.
     - medium
     - The drop counts in ``ERR_EGRESS_DROP`` beside the response sink's
       drops, and so raises the egress drop interrupt.
     - ``port_bridge_small`` and ``port_bridge_large`` (late data with and
       without room, and data in the last cycle before the timeout), and the
       egress checker's assertions on the drop pulse.
   * - T4
     - In the top-level coverage runs the node ran as a Verilator library
       whose counters were read after the library's model had been freed,
       so every node line, branch and cover point read billions of hits and
       no node figure could fail.
     - medium
     - The coverage models write their counts before the final blocks run,
       and ``make coverage`` fails a run in which any point counts more
       than 8,192 times its simulated clock cycles.
     - ``make coverage`` (``counts_units``, ``counts_mesh`` and
       ``counts_top_small``).
   * - T5
     - The small build's whole-build timing after synthesis reported
       -21,500.7 ps, all on two core reset nets that synthesis leaves
       unbuffered, so it gave no figure of the build's real paths.
     - low
     - Before placement only data pins are timed. Whole builds are timed
       through timing models of their synthesized blocks, and paths through
       a block model's reset pin are cut, with the reason in ``syn/fz.sdc``.
     - ``make synth`` (builds ``small`` and ``large``).
   * - T6
     - The small build was laid out unit by unit, not whole, and the large
       build had no whole-build timing.
     - medium
     - ``make pnr`` lays out the small build whole with its cluster tile
       and controller as blocks placed as macros, and ``make synth`` times
       the large build of 64 tiles and the controller with the blocks'
       models.
     - ``make pnr`` (block ``small``, whose top still misses setup, see the
       known issues) and ``make synth``.
   * - T7
     - The controllers' synthesized netlists against their RTL stayed
       undecided within 8 GB and 2,400 s as one proof.
     - medium
     - The controller is proved unit by unit on a synthesis that keeps its
       units, and its top with the units as black boxes.
     - ``make pnr-block`` for blocks ``ctrl`` and ``small`` (commit
       34a74b6): each controller, laid out with its units kept, passes
       routed against synthesized whole, and all thirteen units and the top
       with the units as black boxes pass against their RTL, the large
       governor among them with its fit and sum units as units of their
       own.
   * - C1
     - The small build laid out whole missed setup by 1,354.4 ps at WC and
       100.1 ps at BC on paths from the core reset synchronizer in the top
       across the die into the reset trees of all seventeen blocks. The
       large build has the same structure with 65 blocks.
     - high
     - Every laid-out block registers its core reset once at its boundary
       in a retiming flop that is cleared asynchronously by the block's reset
       pin and released on the block's own clock, and the controller does
       the same with the TAP reset. The top-level reset net ends at one flop
       per block and is timed as a one-cycle path. Every block has one
       stage, so every node leaves reset in the same cycle.
     - ``fz_mesh_checker`` (every tile's retimed reset releases in the same
       cycle, one edge after the mesh's reset), every reset and first-cycle
       test of both builds (``top_reset_*``, ``top_random_state_small``,
       ``top_tap_*``, ``top_boot_*``), ``top_mid_traffic_reset_small``, and
       ``make pnr-block`` of the small build whole, where every reset path
       meets (the top still misses setup by 44.7 ps on chip inputs into the
       controller, see the known issues).
   * - C2
     - A setup marker closed an open capture handshake, so an acknowledge
       that came after the next stream's setup marker, while its first
       request was high, was taken for the new request, and the tile
       captured in the wrong window.
     - high
     - A node raises a request only after the previous handshake has
       completed with the acknowledge seen low. A handshake that does not
       complete within the capture timeout is released and counted as a
       capture error, and the done response waits for the handshake to
       close.
     - ``node`` (late acknowledge across a stream boundary, acknowledge
       after the timeout and after the release, done response that waits),
       the node checker's handshake assertion, and
       ``top_capture_late_small`` and ``top_capture_late_large``.
   * - C3
     - A repair chain load during an MBIST run changed the chain after the
       read-back, so redundancy analysis could assign a spare that the load
       had already used.
     - high
     - A chain load does not start while an MBIST stream is active in the
       node. Its packets are still stored and free their slots, and the
       repair-loaded response follows the stream's done response.
     - ``node`` (loads during the read-back, the memory test and after the
       run, and a node reset with a load held), the node checker's hold
       assertion, and ``top_repair_during_mbist_small`` (signature,
       compressor session and boot checked against the model).
   * - C4
     - A tile that never answered its signature read kept the compressor's
       session busy until a core reset.
     - medium
     - A signature read times out after ``COMP_READ_TIMEOUT`` quiet cycles.
       Every programming session first runs a check pass that reads and
       encodes every tile and programs nothing, so a tile that never answers
       ends the session with an error status and cause before any fuse bit
       is programmed. Later answers are dropped by a pass tag, and
       ``ERR_READ_TIMEOUT`` counts the timeout.
     - ``fuse_prog_small`` and ``fuse_prog_large`` (a tile withheld from the
       check pass, a tile withheld only from the programming pass, late
       answers into both passes of the next session, a timed-out dry run),
       the programmer checker's quiet check pass, and
       ``top_signature_timeout_small``.
   * - C5
     - ``.ci/run`` held to two cores took 124.5 minutes, past the 120-minute
       limit of one CI run, because the test lane had a fixed share of one
       job on two cores and one core idled once the other lanes ended.
     - high
     - The CI lanes run under one job server with a slot per core, every
       runner takes a token for each job beyond its first, and the longest
       builds and runs start first. The router's simulation model was made
       smaller and the redundancy analysis cover stage is evaluated only in
       the cycles that load it.
     - ``.ci/run`` held to two cores, measured (see the README).
   * - C6
     - A stream in error could be released, by its last done response or by
       a write of 0 to its state word, while its abort marker still waited
       in the injection scheduler. The setup marker of a newer stream on the
       same tiles could then be picked first, and its nodes took the older
       abort marker and ended the newer stream early without an error.
     - high
     - Pending abort markers win every pick over setup markers and data, so
       on every tile an older stream's abort arrives ahead of a newer
       stream's setup on the in-order multicast path. A stream number stays
       held until its abort marker's header has been built.
     - ``stream_ctrl`` (phase 12: release by the state word and by the last
       done response, and a reused number), the stream control checker's
       ``a_abort_first`` and ``a_abort_number_held``, and
       ``top_abort_order_small``.
