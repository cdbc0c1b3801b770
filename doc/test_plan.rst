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
       under egress backpressure, stream data passing a read that waits for
       egress room, the reservation given back by the read timeout, late read
       data after the timeout dropped and counted when egress is full and
       delivered without a count when it has room, data in the last cycle
       before the timeout, one error
       cause from both sources in consecutive cycles, message packing, the
       message flag on every last beat and a message held with ``TREADY``
       low, reset in mid-packet and an access in the first cycle after
       reset.
   * - ``tap``
     - Every controller state transition against a model of the standard,
       IDCODE after both TAP resets, BYPASS and every unused code, register
       accesses through a register file model, injection with FIFO full and
       dropped words, ``trst_n`` and ``rst_n`` in mid-traffic, accesses
       around the end of each reset, and the injection free count captured at
       48 offsets after a core reset, which must read 0 or 16 while nothing
       is pushed, with ``tck`` at 50 MHz.
   * - ``regs_large``, ``regs_small``
     - Access type and reset value of every register, ``pslverr`` cases,
       window forwarding with a stretched ``pready``, APB against TAP in one
       cycle, a read by one requester in the cycle after a write by the
       other, counters and their high-word latch.
   * - ``stream_ctrl``
     - Credits, pacing against the slot rule, one word per cycle into and out
       of the stream buffer, holds without credit, data for a closed stream,
       the abort marker after a timeout (S2), a slow and a fast stream on
       one hub (S3), data packets of one to seven words right behind their
       OPEN, messages counted at the egress port, a paused event held on the
       port holding the resume until it is taken, and a done event on the
       port refusing an OPEN of its stream.
   * - ``governor_small``, ``governor_large``, ``governor_props_small``
     - Admission order, weight fit, disjoint tile sets, release on done, the
       completion timeout and the hold after it (S2), admission held until
       repair-done, an OPEN in the first cycle after a core reset weighed and
       admitted (R9),
       aging with a pass counted for every older queued stream, a stream aged
       behind an older one blocking younger streams, an admission that ages a
       stream holding back the younger streams behind it, a stream with an
       empty tile set under budget writes of 0 and 0xffff with its events in
       order, and the budget
       properties of ``make formal`` as assertions. At every admission that
       follows a release or an admission, the checker asserts that no older
       queued stream fits. Phase 14 releases four streams queued on one tile
       set in turn, at twelve offsets of the admission walk, and expects the
       next oldest 3 cycles after each release. Phase 15 runs 1,500 random
       steps of OPEN, release and budget change over overlapping tile sets. ``governor_props_small``
       checks them at the builds' widths (16-bit budget, 8-bit tile weights),
       which the proofs narrow to 5 and 2 bits.
   * - ``resp_sink``
     - Egress drops when the buffer is full, reserved read data, internal
       consumers.
   * - ``router_*``
     - Random traffic on every VC with downstream backpressure, order within
       each packet, multicast trees over every rectangle on 2 x 2 and 4 x 4
       meshes, back-to-back 8-flit multicast packets at one flit per cycle
       (R1), one flit per cycle on one VC (R4), a packet that takes the
       escape VC and returns to the adaptive VC at the next hop, reset in
       mid-traffic and destinations beyond the mesh edge. In every router
       test the checkers compare each registered stage 1 request with the
       request that the registered state gives, and count credits and owners
       against the room and owner flags (R4).
   * - ``hub_large``, ``hub_small``
     - Delivery to exactly the addressed or matching nodes, order per VC,
       packet-atomic response merge, 512 multicast flits in 512 cycles (R1),
       reset in mid-traffic.
   * - ``mesh_large``, ``mesh_small``
     - Multicast and unicast delivery from the controller's port to every
       node port of both builds, with node stand-ins.
   * - ``mesh_props_small``, ``router_order``, ``mesh2x2_props_small``
     - The router and mesh properties of ``make formal`` as concurrent
       assertions: the link properties (credits, buffer counts, framing, the
       request invariant, edges and exits) at every router of the small mesh
       testbench, the watched-packet order and delivery checks of router
       (0,0) over 300 reset episodes of random traffic under back-pressure
       (the reduced order proofs run the same checks with traffic on the
       Local input and one VC only), and the watched-packet checks of a 2 x 2 mesh over 400 episodes, half
       of them with the watched packet alone, where it must leave within 9
       cycles of injection.
   * - ``node``
     - Double buffering at every divisor, packets of one to seven words in
       both record formats at divisor 2 without a lost strobe, slot and
       window timing, staggered capture at the global phase (S5), timeouts,
       masks, the fail log limit and queue holds, done counts, registers,
       repair loads in every arrival order, reset in mid-stream, and whole
       patterns in the last word of a packet shifted when S x R is under 32
       (8-bit records at S = 1 and 2, 24-bit records at S = 1) while fill of
       less than one pattern is dropped.
   * - ``tile_model``
     - The testbench tile model's arithmetic against plain operators, its
       clock controller and its repair chain.
   * - ``lz_encoder``
     - The encoder at a 256-byte and at an 8-byte window, fed from
       ``dv/tests/cases/lz_encoder*.hex`` (written by
       ``dv/lzprog/gen_lz_cases.py`` from the LZ reference model): random
       streams, long runs, period-2 and period-3 patterns, matches at the
       window distance, runs around the 34-byte limit, streams where the lazy
       rule fires, and repair fields. Every token is compared bit for bit. Back
       to back, every byte must be taken in its cycle, then again with input
       gaps and token stalls, and after a reset in mid-session.
   * - ``fuse_prog_large``, ``fuse_prog_small``
     - Compressor and programmer with the fuse macro model and a mesh stand-in
       that answers signature reads out of order. Sessions from
       ``dv/tests/cases/fuse_sessions_*.hex`` are compared word for word with
       the reference model's session words: the 3% image size in one and in
       two sessions, two sessions across a core reset, an empty session, a
       dry run, weak bits fixed by retries, a stuck bit and a bit already at
       one that abort, an aborted session followed by a good one, the array
       end, a core reset in mid-programming and the refused start after it,
       a core reset in the pulse of each length and copy bit with the cut bit
       read back as 0 and as 1, followed by the walk and the next start,
       register errors, a tile withheld from the check pass (first and
       middle tile of the mask, nothing programmed), a tile withheld only
       from the programming pass, late answers into both passes of the next
       session, and a timed-out dry run.
   * - ``lz_decoder``
     - Token streams from ``dv/boot/gen_boot_cases.py`` decoded against the
       LZ reference model: distances 1, 2 and 3 inside a four-byte copy at
       every byte alignment, matches across the history's bank boundaries and
       its wrap, distance 256, 34-byte matches, literals only, encoded repair
       fields and an 8-byte window. Each stream runs at full rate, where its
       cycle count is checked against one cycle a literal and one per four
       bytes of a match, and again with stalls on both sides. Reset in
       mid-stream and a word offered in the first cycle after reset.
   * - ``fuse_reader_*``
     - The reader and distributor from fuse images of the reference model, in
       both builds: blank array (R9), one, two (R2) and three sessions, an
       aborted session skipped (R7), a session cut off after its marker, a
       header whose length and copy differ in one bit, each bit both ways,
       after two sessions that load (``fuse_reader_copies_*``), a
       flipped token flag in the last (S4) or the first session, later
       sessions exceeding spares on repaired memories, the 3% boot in one and
       two sessions (S6) with its cycle count, and a core reset in mid-boot
       followed by a register read in the first cycle after it. Every tile's
       repair words, the walk result, the status flags and every register
       are checked against the model, the merge RAM starts from random
       contents, and no repair flit may leave before every CRC is checked.
   * - ``lz_roundtrip``
     - The RTL encoder and decoder at an 8-byte window on 3,000 random and
       periodic 12-byte messages, with the token properties of the encoder,
       the decoder's reset state until its start, the round trip and the
       40-cycle bound of ``make formal`` as bound checkers. The longest encode
       and the longest round trip are reported.
   * - ``ra_props``
     - The redundancy analysis testbench (``tb_ra``) with the CAM's state,
       pick stage and apply stage properties of ``make formal`` bound into the
       CAM as assertions.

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
   * - ``top_reset_open_small``, ``top_reset_open_large``
     - An OPEN of one tile type over a band of rows, sent in the first cycle
       in which ingress takes a transfer after the core reset. The stream
       reads as queued while repair-done is still low, is admitted after
       repair-done with the weight of its tile set, and finishes with the
       model's scan data, fail entries and stream window.
   * - ``top_stream_reset_state_small``
     - The stream window of every stream never opened since the core reset,
       read in the first cycle after reset and after a stream has sent its end
       marker and the core was reset again.
   * - ``top_reset_values_small``, ``top_reset_values_large``
     - Reset values of the register chapter: ``STATUS`` and a tile table word
       read in the first cycle after a core reset (every tile of the small
       build, the first and last tile of the large one, one reset each),
       ``LIVE_BUDGET``, the controller and programmer registers after the
       repair boot, and the counts of every stream never opened.
   * - ``top_tap_basic_small``
     - IDCODE after ``trst_n``, after the five-``tms`` reset and after a
       ``trst_n`` in mid-shift, the IR capture value, the BYPASS delay, every
       unused code, and the lengths of the access and injection registers.
   * - ``top_tap_registers_small``
     - TAP reads and writes against the APB view of the same registers,
       refused TAP accesses, and an APB write started at 20 offsets around a
       TAP write to the same register.
   * - ``top_tap_inject_small``
     - A stream injected through the TAP alone, and one beside an
       AXI4-Stream stream, with fail entries and stream statistics from the
       model.
   * - ``top_tap_reset_small``
     - ``trst_n`` during an injected packet and during a register access,
       ``rst_n`` while the TAP shifts, words pushed and accesses made while the
       core is in reset, and accesses in the first usable cycle after each
       reset.
   * - ``top_tap_core_reset_small``
     - Core resets while a packet is injected through the TAP. Long resets
       fall in the scan of word 0, 1, 2, 3 or 6 of a seven-word packet, and
       short pulses of 2 to 60 cycles end before that word's update. The
       packet is an acknowledged write whose payload words are whole read
       packets, so a tail that reached the bridge would show as read data or
       as a length error. The dropped-word count, the open and discarding
       bits, the error counters and the acknowledge of a packet sent whole
       after a pulse are checked against the model. Core resets also fall
       around the start of a TAP write and just after the start of a TAP
       read. After every reset a TAP access and an injected write and read
       are checked.
   * - ``top_tap_trst_inject_small``
     - ``trst_n`` after 1 to 6 words of an injected packet, in the shift of
       the next word or right after the last push, while an AXI4-Stream
       stream runs on the other half of the tiles. Every round counts one
       abandon, clears the injection status and is followed by an injected
       write and a TAP read. The stream's results, the written registers and
       the error counters are checked against the model at the end.
   * - ``top_rect_edges_small``, ``top_rect_edges_large``
     - Multicast writes, OPEN, CLOSE and scan data with rectangles outside
       the build (small build only, since the large build's coordinate fields
       cannot leave it), unordered, and both at once. Each is dropped and
       counted in ``ERR_BAD_COORD`` or ``ERR_BAD_RECT``, and the stream that
       the bad commands name stays free and then runs. Multicast writes and
       streams to every corner tile, every edge row and column, the whole
       build and a typed band reach exactly their tiles.
   * - ``top_lost_strobe_large``
     - Lost strobes of one stream over all 256 tiles at divisor 4.
   * - ``top_shared_hub_large``, ``top_shared_hub_variant_large``
     - A slow and a fast stream whose tiles share hubs (S3). The fast
       stream's capture windows last 11 cycles, the stagger period from
       reset plus the 9 cycles from request to synchronized acknowledge, so
       every window captures, and the variant has none. Shift slots, lost
       strobes, fails, overflows and capture errors of both streams are
       read.
   * - ``top_mbist_small``, ``top_mbist_large``
     - MBIST streams over eight tiles with mixed geometries and random stuck-at
       cells, rows, columns and faults in unused spares, one stream per
       background with every address order. Repair records, signatures read
       by unicast reads (twice after the last run, R8) and done counts equal
       the model, with must-repair rows and columns, a CAM overflow and a
       memory with no cover. Every tile's chain is read back once per run and
       keeps its contents.
   * - ``top_repaired_mbist_small``, ``top_repaired_mbist_large``
     - MBIST after a boot that loaded repairs: a memory with both rows taken
       gets one new fail and takes a column (R10), a memory with every spare
       taken is unrepairable, and a memory with one row taken covers three new
       fails with its last row and both columns (the later session on a
       repaired memory, seen from redundancy analysis).
   * - ``top_boot_one_*``, ``top_boot_two_*``, ``top_boot_crc_*``
     - Boot from images written by the model in both builds: one session,
       two sessions of which the second holds only the tiles it changes (R2,
       S6) and merges a memory past its spares, and a last session with a
       flipped token flag that the CRC leaves out (S4). Every tile's chain
       equals the model's merge bit for bit.
   * - ``top_boot_walk_small``, ``top_boot_reset_small``
     - The boot walk over an uncommitted session with a length and a header
       with none (R7), and a core reset in mid-boot followed by an OPEN in the
       first cycle after it.
   * - ``top_program_small``, ``top_program_large``
     - MBIST signatures read twice (R8), a dry run whose encoder cycles are
       checked against one byte per cycle, the signatures compressed and
       programmed through the repair registers, the array compared word by
       word with the model's session, a boot from it, and a second session
       of new repairs after a core reset, booted and merged.
   * - ``top_prog_faults_small``, ``top_prog_reset_small``
     - Weak bits fixed by retries, a stuck bit that aborts a session, the
       next session found behind it (R7), a session cut off by the array end
       and a refused start, and a core reset in mid-programming with the boot
       stopping at the session that has no length.
   * - ``top_capture_late_small``, ``top_capture_late_large``
     - The capture handshake against tile clock controllers that answer
       inside the window, after it, long after it, with no timeout set, and
       never, over two streams on the same tiles, the second opened behind
       the first. Every window raises one request, each tile's capture errors
       equal a cycle model of the node chapter's handshake rules (in the
       stream window and ``CAPTURE_ERRORS``), and for every tile with a
       timeout the done event leaves after its last acknowledge or at least
       the timeout after its last request fell.
   * - ``top_repair_during_mbist_small``
     - Repair packets injected into the controller's link while two tiles
       run MBIST, one during the read-back and one during the memory tests.
       Each load starts after the tile's last SRAM access, the signatures and
       done counts are those of a run without the loads, the session holds
       those repairs, a second run reads back the loaded chains and counts
       their spares as used, and the boot loads the session. No port
       sequence puts a repair packet next to an MBIST run, because the
       distributor sends repair data only before admission opens, so the
       testbench drives the packets into the distributor's port of the
       controller's link.
   * - ``top_signature_timeout_small``
     - Sessions whose signature reads the testbench withholds. With the
       first tile of the mask withheld the session is still busy 200 cycles
       before the read timeout and ends after it with cause 6, nothing
       programmed and ``ERR_READ_TIMEOUT`` counting it. The middle tile and
       then the last repaired tile withheld for the whole session also time
       out in the check pass, with nothing programmed and the array equal to
       the model's. Late answers are dropped and the next session commits.
       Then the last repaired tile is withheld from the first fuse pulse on,
       which comes from the programming pass. That session ends with cause 6,
       keeps its length behind the committed session with blank mask words
       and the model's first two token words, and the boot skips it and
       loads the committed session. The testbench withholds a tile by
       forcing its node's response link idle and not ready.
   * - ``top_length_cut_small``
     - A committed session, then a core reset in the pulse of every length
       and copy bit of a second session, with the cut bit read back as 0 and
       as 1. After each reset the boot loads the first session alone, the
       walk registers and ``STATUS.boot_truncated`` match the model, the
       array matches the model's image, and the next start is refused with
       cause 4, except where the copy is complete and the session is skipped
       and a third session is programmed behind it.
   * - ``top_target_one_large``, ``top_target_two_large``
     - The repair boot target with 3% of the 4,096 memories repaired at
       random, in one session and in two (2% then 1%), from images the model
       writes into the fuse model. The image size is checked against 16,384
       bits and the cycles from reset release to repair-done against 12,000,
       and both are printed.
   * - ``top_target_prog_one_large``, ``top_target_prog_two_large``
     - The same target from images that the compressor programmed from MBIST
       signatures of 4,096 x 72 memories, each session compared with the
       model's words before the image size and boot cycles are measured. A
       dry run before each session checks the encoder at one byte per cycle
       plus at most 8 flush cycles.
   * - ``diag_subset``
     - Ten stuck-at faults of the diagnosis list (every twentieth) on the
       netlist core of tile (2, 1), one boot and stream each, with fail logs
       checked against kyupy's prediction. The other 15 tiles run the RTL
       core.
   * - ``top_budget_pause_large``
     - Three admitted streams and the budget lowered mid-pattern twice: the
       youngest pauses, then the next youngest, and each resumes in age order
       when the budget is raised. Scan data, fail entries and done counts
       equal those of an unpaused run, the node counters count no lost
       strobe, and admitted plus pausing weight is polled against the live
       budget while the streams pause and resume (R3).
   * - ``top_budget_harvest_small``, ``top_budget_harvest_large``
     - A tile harvested in its node and in the tile table inside a multicast
       rectangle shows no scan enable, strobe, capture request or SRAM
       access, its node counts nothing and the stream's weight and shift
       slots leave it out, while the other tiles match the model.
   * - ``top_budget_end_out_small``
     - A decrease after a scan stream's end marker has left: the stream is
       not paused, stays charged with the decrease pending, and the live
       budget takes the target after its done (R6, scan side).
   * - ``top_budget_reset_small``
     - A core reset while a stream is pausing, an OPEN on its tiles in the
       first cycle after it, and the budget registers at their reset values.
   * - ``top_budget_aged_small``
     - The design review's case R5 with an aging limit of 1: an aged stream
       that needs tiles of a younger paused stream is flagged, a younger
       stream is admitted past it, and the paused stream resumes and finishes
       before the aged stream is admitted.
   * - ``top_budget_mbist_pause_small``, ``top_budget_mbist_unpaused_small``
     - An MBIST stream over one finished, one harvested and two running
       tiles, paused and resumed (R6, S1), against the same stream run
       without a pause: events, budget registers while paused, an idle
       harvested tile, done counts and signatures.
   * - ``top_budget_utilization_mix_large``
     - 32 seeds of 64 groups of one to four tiles, group weights 4 to 24,
       one pattern of 36 to 96 load-only records at divisor 4 each, opened
       together after repair-done at the reset ``AGE_LIMIT`` under a budget
       of 48, drawn as the known issues give it. The average admitted weight
       from the first admission to the last is checked against 90% on every
       seed.
   * - ``top_budget_utilization_large``
     - 64 queued groups of mixed weights and tile sets under a budget of 48.
       The average admitted weight from the first admission to the last is
       read from the weight accumulator and the cycle counter and checked
       against 90%, and the budget polls check that it is never exceeded.
   * - ``top_continuity_large``, ``top_continuity_heavy_large``,
       ``top_continuity_capture_large``
     - Four tile types streaming at once with 24-bit records at divisor 4,
       alone, with one type failing on 40 slots so that fail queues fill, and
       with capture windows. Lost strobes are measured at the tile ports and
       by the node counters against 3%.
   * - ``top_lost_strobe_long_large``
     - The first continuity target over 20 patterns of all 256 tiles at
       divisor 4, against 1%.
   * - ``top_budget_decrease_large``, ``top_budget_decrease_quiet_large``
     - Four admitted streams at divisors 4, 6, 9 and 16 in bands of rows,
       the slowest farthest from the port. The target is lowered mid-pattern
       five times under the slowest stream alone, at spread times and raised
       after each, and then under the three youngest. The cycles from each
       write to the budget-reached interrupt are checked against the bound
       of the stream control chapter (R3). The model computes every term,
       the response term B from the settings of the run (``FAIL_LIMIT`` 3,
       no stream closed and no register packet during the windows). Scan
       data, fail entries (which egress may drop), paused and resumed events
       in age order and the stream windows equal the model's. The quiet case
       has no failing slot and ``FAIL_LIMIT`` 0, so its B is 0.
   * - ``top_mbist_abort_small``, ``top_mbist_abort_large``
     - An MBIST stream over four tiles whose completion timeout expires
       inside a 20,480-operation memory, so that the abort marker cuts the
       run (R6, S1). One tile has finished before the abort. The error event
       and no done event, the release once every done response is in, the
       done sums, the state word, the budget registers, the stream error
       interrupt, idle SRAM ports after the release, the signatures and
       ``MBIST_STATUS`` are checked. The same stream number then runs the
       whole program and gives the model's signatures, ``MBIST_STATUS`` and
       ``MBIST_OPERATIONS``.
   * - ``top_scan_abort_small``
     - A scan stream at divisor 16 whose completion timeout of 1 cycle
       expires while its nodes still drain their packets (S2). The error
       event and no done event, the release once every node has answered,
       the state word and the budget registers are checked, and the same
       stream number then runs a whole stream without compare. The tiles
       only count strobes in the cut stream.
   * - ``top_abort_order_small``
     - A load-only scan stream at divisor 16 on tiles (0,0) to (1,1) times
       out after its end marker while three streams in turn run on tiles
       (2,0) to (3,1) and a stream with three full data packets waits for
       tile (0,0). One done response of the timed-out stream is withheld, so
       its release comes from the case, by that last done response or by a
       write of 0 to its state word, 0, 5 and 11 cycles after the error
       event. The waiting stream must end with a done event and no error
       event, and its window must count every record with no lost strobe.
       The other streams are checked against the model. The waiting stream
       then reuses the timed-out number, and an OPEN of that number before
       the release gets a rejected event. Reuse after a state word write is
       not tested, because nodes of the old stream may still answer its
       abort marker with done responses that count for the reopened stream.
   * - ``top_abort_order_split_small``
     - The same rounds with the second and third of the three streams on one
       column each, so both are admitted together when the first is done
       and their admission order does not change what a tile sees.
   * - ``top_core_reset_mbist_small``
     - A core reset while the engines test their memories, with a register
       read in the first cycle after it, idle SRAM ports, signatures and
       ``MBIST_CONTROL`` at their reset values, and a whole run after it. A
       second core reset in mid-programming, with a programming start written
       in the first cycle after it, which is refused because the boot walk
       has not ended.
   * - ``top_tap_reset_traffic_small``
     - ``trst_n`` during a repair boot, a scan stream, an MBIST stream and a
       programmed session. After each, an APB read and a node read on
       AXI4-Stream are made in the first ``clk`` cycle after the TAP
       controller leaves reset, and a TAP read and write in the first usable
       cycle. The boot chains, stream results, signatures and session words
       equal the model's.
   * - ``top_random_mix_small``, ``top_random_mix_large``
     - Constrained-random traffic on eight seeds in the small build and two
       in the large build, one case file each: scan
       streams over disjoint and overlapping groups with random formats,
       divisors, shift and pattern counts, compare enables, capture windows
       and failing slots, fail-log overflow, an MBIST stream with random
       faults, a budget decrease that pauses the youngest streams and a raise
       that resumes them, multicast and unicast register writes with and
       without acknowledge, node reads, TAP register accesses and injected
       reads, egress backpressure and malformed ingress packets. The checks
       are the order-free ones listed in ``dv/top/README.rst``.
   * - ``top_short_packets_small``
     - Five scan streams run one after another over one tile type, with data
       packets of three words, of seven and then two words, of two words, of
       one word, and of two and three words with compare records. Scan data,
       fail entries, events and each stream's window against the model.
   * - ``top_egress_hold_small``
     - Three streams on rows 0 to 2 are paused by a budget of 0 while egress
       ``TREADY`` is held low. The budget is then raised and a fourth stream
       is opened on row 3, and the hold goes on for 30,000 cycles, during
       which the three streams read ``PAUSED``, the fourth ``QUEUED`` and
       the budget registers their expected values every 5,000 cycles. After
       the drain the youngest stream must resume within 3,000 cycles, the
       streams resume oldest first, the fourth is admitted after every
       paused event, and every stream ends with scan data, fail entries
       (which egress may drop, counted in ``ERR_EGRESS_DROP``) and its window
       against the model.
   * - ``top_budget_one_pause_small``
     - Four streams, one per row, and four decreases at spread times, to the
       total weight less the youngest stream's weight and to the total less
       one, so that the youngest stream's pause alone reaches the target.
       Once the live budget has the target, the admitted weight must come
       back to the total less the youngest stream's weight, so any other
       stream paused with it is resumed, and the youngest stays paused until
       the budget is raised. The second youngest stream's paused and resumed
       events are allowed, and its paused cycles are printed. Every stream
       ends against the model.
   * - ``top_budget_release_pause_small``
     - Three long streams on rows 0 to 2 and, in each of 61 rounds, a short
       stream on row 3 whose end marker is out, so it cannot pause. The
       target is the long streams' weight and is written 50 to 110 cycles
       after the end marker was seen, one cycle later each round, so that
       the short stream's release falls before, during and after the
       choice of the streams to pause. The two youngest long streams may
       pause in any round. Once the short stream is done every long stream
       must read ``ADMITTED`` with the admitted weight equal to the target,
       and every stream ends against the model.
   * - ``top_error_hold_small``
     - An MBIST stream over row 0 with a per-tile weight of 2 is paused in
       its read-back by a target below its weight, and its completion
       timeout of 300 cycles expires before the pause can take effect. Its
       weight returns to the admitted total, so the older scan stream on
       row 2 is paused too. The cycles from the write to the live budget
       taking the target are checked against the bound below, the error
       event must leave no earlier than 300 cycles after the write, the
       stream is released with zero done sums, ``MBIST_STATUS`` reads ended
       and aborted with no operation issued, the SRAM ports stay idle, and
       the same stream number then runs the whole program against the
       model. The scan stream resumes and ends against the model.
   * - ``top_heavy_fail_small``
     - Four tile types stream at once at divisor 4 with no fail limit, and
       type 0 fails on 30 of the 38 slots of every pattern, first with egress
       ready one cycle in four and then with egress open. At every tile each
       record must arrive whole and in order, every fail entry must leave
       egress in order or be counted in ``ERR_EGRESS_DROP`` (and in the
       stream's drops in the first round), and every stream must end with
       its window against the model. Lost strobes are printed, not bounded.
   * - ``top_short_patterns_small``
     - Three streams at divisor 2 whose patterns are shorter than a payload
       word, each in one data packet with no fill bits: twelve load-only
       records with a shift count of 1 (three words), sixteen load-only
       records with a shift count of 2 (four words) and four compare records
       with a shift count of 1 (three words), on rows 0 to 2. Every record
       must be shifted at every tile, with one capture request per pattern,
       the pattern count in each node's ``PATTERNS`` register and the
       stream's shift slots, fails and events against the model.
   * - ``top_aged_block_small``
     - Four one-tile streams with weights 2, 5, 1 and 1 are opened during the
       repair boot with ``BUDGET`` at 6 and ``AGE_LIMIT`` at 1. After
       repair-done the first and third are admitted, and the second, aged by
       the third's admission, must hold back the fourth: both read
       ``QUEUED`` while the first runs, the admitted weight is 3, and the
       admission order at every release follows the aging model in
       ``dv/model/stream_rule_cases.py``. Every stream ends against the model.
   * - ``top_held_resume_small``
     - A load-only stream over tiles (0,0) to (3,1) at divisor 3 is paused by
       a budget of 0 with egress ``TREADY`` held low, and the budget is then
       raised with ``TREADY`` still low. For 2,000 cycles the stream must
       read ``PAUSED`` with no admitted weight and no tile may shift. After
       ``TREADY`` rises the paused and resumed events leave in order and the
       stream ends against the model.
   * - ``top_empty_set_events_small``
     - Ten streams whose tile type (14) matches no tile are opened and closed
       beside two admitted streams, with egress ready half the time, and six
       or seven writes to ``BUDGET`` alternating 0 and 0xFFFF follow each
       OPEN 6 to 24 cycles later. The events of every stream must leave as
       admitted, then paused and resumed in pairs, then done. Whether a
       stream pauses is left free. Each empty stream must read ``DONE`` with
       a weight of 0.

Decrease behind a timed-out stream
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The stream control chapter bounds a decrease only when no stream in error
holds weight. ``top_error_hold_small`` uses that bound's terms with two
streams to pause and the abort in place of the drain: the choice (4 + 2),
the completion timeout (300), the error delay (70), the link wait (40 + 4),
3H both ways with H = 5, the MBIST engine's start interval (647) and drain
(14), one cycle for each of the 8 paused responses, six for each of the 4
done responses and the governor's 4 cycles, 1,147 cycles in all. The count
runs from the setup phase of the ``BUDGET`` write to the read of
``LIVE_BUDGET`` that shows the target.

Budget decrease measurement
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both decrease tests clear every interrupt cause, enable the interrupt, write
``BUDGET`` and count the clock edges from the setup phase of the write, where
the register file samples it, to the first edge that sees ``irq`` high. The
count therefore includes the access phase, in which the write lands, the
cycle in which the governor takes the new target, the one cycle from
``budget_pending`` falling to ``IRQ_STATUS`` and the one cycle from
``IRQ_STATUS`` to ``irq``, so it is at most four cycles longer than the
bound's interval and never shorter. After the interrupt the tests read
``IRQ_STATUS`` and require exactly the budget-reached cause. The interface
specification does not give the router of a tile, so the model takes router
(tx / 2, ty / 2) in the large build and (tx, ty) in the small build for H.
Every decrease in these cases pauses a stream that holds tile (15, 15), so H
is 14 under any placement. The drain term is that of the paused stream with
the largest one.

In ``top_budget_decrease_large`` the model computes B from the settings of
the run as the chapter gives it. ``FAIL_LIMIT`` is 3, the failing slots of
each tile, every stream is still running through the windows, and the case
sends no register packet while it measures, so only the fail term counts.

Single-domain resets
~~~~~~~~~~~~~~~~~~~~

Each reset runs alone in mid-traffic and is followed by an access in the
first cycle after it ends.

.. list-table::
   :header-rows: 1
   :widths: 16 21 21 21 21

   * - Reset
     - Streaming
     - MBIST
     - Programming
     - Boot
   * - core (``rst_n``)
     - ``top_reset_small``, ``top_mid_traffic_reset_small``
     - ``top_core_reset_mbist_small``, ``top_mid_traffic_reset_small``
     - ``top_core_reset_mbist_small`` (start written in the first cycle),
       ``top_prog_reset_small``
     - ``top_boot_reset_small``
   * - TAP (``trst_n``)
     - ``top_tap_reset_traffic_small`` (AXI4-Stream),
       ``top_tap_reset_small`` (TAP injection)
     - ``top_tap_reset_traffic_small``
     - ``top_tap_reset_traffic_small``
     - ``top_tap_reset_traffic_small``

``top_mid_traffic_reset_small`` holds ``rst_n`` low for one cycle while twelve
tiles shift at divisor 2 and four run MBIST, after checking that every tile
was active in the four cycles before. Every port and tile output must be
quiet in that cycle, so a block whose flops were cleared only at its next
clock edge fails. ``ADMITTED_WEIGHT`` reads 0 in the first cycle after the
reset, and a stream over every tile with alternating capture offsets checks
that every node left reset at the edge the interface chapter gives.

The first access after each reset is made on every port. After the core
reset it falls in the first ``clk`` cycle in which the logic is out of reset.
After ``trst_n`` it falls in the first ``clk`` cycle after the TAP
controller leaves reset on the APB and AXI4-Stream ports, and at the first
edge at which the TAP can act on its own port.

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - Reset
     - AXI4-Stream
     - APB
     - TAP
   * - core (``rst_n``)
     - ``top_reset_small``, ``top_reset_open_small``,
       ``top_reset_open_large``, ``top_boot_reset_small``,
       ``top_budget_reset_small`` (OPEN)
     - ``top_reset_small`` (read), ``top_core_reset_mbist_small`` (read,
       and a programming start written)
     - ``top_tap_reset_small`` (register access with Update-DR at the
       second ``tck`` edge, the earliest from Pause-DR, refused as the TAP
       chapter requires, and at the sixth, served)
   * - TAP (``trst_n``)
     - ``top_tap_reset_traffic_small`` (node read, four times)
     - ``top_tap_reset_traffic_small`` (read, four times)
     - ``top_tap_basic_small`` (IDCODE), ``top_tap_reset_small``
       (injection and access register), ``top_tap_reset_traffic_small``
       (register read and write)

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

Gate-level runs
---------------

``make gate-sim`` runs outside CI, on the small build's netlist from ``make
synth`` with the kit's cell models. ``make gate-reset`` starts the netlist
from unknown values in every register and RAM word, holds ``rst_n`` and
``trst_n`` low for 16 clocks, releases them and checks on each of the next
400 clocks that every control output is 0 or 1. These are the AXI4-Stream
valid and ready, ``pready``, ``pslverr``, ``irq``, ``tdo_en``, the fuse
macro's read enable and program pulse, and each tile's scan enable, shift
strobe, capture request, memory read and write, and repair shift and update.
The fuse read and program addresses are checked while their enable or pulse
is high, and each tile's repair chain data while its repair shift is high.
The run prints how many cycles each of these conditional checks acted on.
``make gate-top`` runs the top-level testbench on the netlist with the case
``backpressure_small``, which boots from a blank fuse array and sends one
scan stream with failing slots to every tile under egress backpressure. Its
expected values come from the reference model, as in the RTL run. The bound
checkers of the RTL modules are left out, because the flat netlist has none
of those modules.

Simulators
----------

``make test`` runs every manifest on every seed once. A test runs under
Verilator unless it needs four states, and then it runs in the simulator of
``tools/flow.mk``. The unit, mesh and small top-level tests run on models built
with coverage, and each passing run's coverage data is what ``make coverage``
measures (see ``doc/coverage.rst``). The large build's top-level tests run on a
model without coverage. The runner prints a ``BUILD`` line for every model and
a ``PASS`` or ``FAIL`` line for every run, each with its wall time and its
processor time (user and system time of the process and of its children), and
closes with the processor time of the builds, the runs of each simulator and
the model suite. ``results.json`` in the run folder records every run for
``make coverage``.

A manifest with ``simulator: four-state`` runs in the four-state simulator.
These tests check what only four states can show, and each manifest gives
its reason beside the key. ``simulator: default`` sends a test there too,
where that costs less, and ``diag_subset`` is the only such test. It is the
one run of a model of its own (the small build with the gate netlist of the
tile core), which took 13 minutes of processor time to build with coverage
under Verilator.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Tests
     - Reason
   * - ``top_reset_small``, ``top_reset_values_small``,
       ``top_reset_values_large``, ``top_stream_reset_state_small``
     - The run starts every flop at X. The testbench checks with ``!==`` that
       the ports and tile outputs are low in reset, and reads reset values
       and stream windows in the first cycle after a reset, so a flop that the
       reset leaves unknown fails the run. Under Verilator that flop holds a
       random value, which the checks catch only when it differs from the
       expected one.
   * - ``regs_small``, ``regs_large``
     - Every register is read back for its reset value from an X start, for
       the same reason.
   * - ``top_random_state_small``
     - The ``random_state`` start of ``fz_top`` reaches every flop, the nodes
       included. Under Verilator the node library starts from zero.

The other testbenches test for X only on the words that ``$readmemh`` reads
from their case files, and each case ends with an end step or a length of its
own, so they read no X or Z from the design on purpose. A ``random_state``
manifest gets the
random start of every variable under Verilator, because every run passes
``+verilator+rand+reset+2`` with its own seed to a model built with
``--x-initial unique``. This covers the modules that the manifests name
(``fz_ram_sp``, ``fz_lz_decoder``, ``fz_hub``, ``fz_node`` in its unit
testbench, ``fz_async_fifo``, ``fz_sync``, ``fz_reset_sync``, ``fz_rr_arb``,
``fz_router`` and ``fz_tap``), each built flat in its testbench.

The diagnosis subset's manifest names the make target that writes its case
and netlist (``prepare: diag-subset``). The runner makes it as one of its
jobs, before the test's build or run, so the other builds and runs go on
meanwhile. A failure to make it fails the test.

You run one test with ``python3 dv/run_tests.py NAME`` in the four-state
simulator, or with ``--sim verilator`` under Verilator, and the whole suite as
``make test`` runs it with ``--sim auto``. With ``--exact`` the names must
match whole test names, not parts of them. ``--out`` sets the folder of the
runs, and ``--build-jobs`` and ``--build-timeout`` set the jobs and the time
allowed for each model build (4 jobs and 3,600 s unless given). Under
``--sim verilator`` a manifest that says ``verilator: no`` is skipped and
reported. ``--coverage`` builds the models of the parts in
``--coverage-parts`` with coverage.

The runner starts the prepared inputs first, then the builds and runs with the
longest manifest timeouts first, under either simulator, and queues a model's
runs as soon as its build ends. A long top-level run therefore does not start
last and hold up the end of the suite.

The runner builds one model for each testbench, file list and build, and every
manifest that shares them runs on that model. It prints a ``BUILD`` line with
the time of each model's Verilation and C++ compile and the peak memory of the
build's largest process. Every warning is fatal. Verilator writes the C++ and
exits, and the runner then compiles it with make and the model's own makefile,
so that Verilator's memory is free during the compile. The model is built with
these options:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Option
     - Reason
   * - ``--main --exe --timing --assert``
     - The testbenches use delays and events, and the checkers' assertions
       must run. The model is a binary with Verilator's own ``main``.
   * - ``--timescale 1ns/1ps``
     - A file without a time unit takes the testbenches' unit.
   * - ``--x-initial unique``, ``--x-assign fast``
     - Every variable starts from a random value. Each run passes
       ``+verilator+rand+reset+2`` and ``+verilator+seed+N`` with its own
       seed, which gives the random start state that a ``random_state``
       manifest asks for, here to the whole testbench.
   * - ``-j 4``, ``make -j 4``
     - Four Verilation threads and four C++ compile jobs, so that a build
       leaves room on a shared machine.
   * - ``--output-groups 0``, ``--output-split-cfuncs 2000``
     - Many small C++ files instead of a few large groups. With the default
       grouping and ``-Os``, one group of nine files of the small top-level
       model compiled alone for over 13 minutes.
   * - ``OPT_FAST=-O1``, ``OPT_GLOBAL=-O1`` on the make command of the
       top-level models, ``-O0`` on that of the unit models
     - A lower C++ optimization than the default ``-Os``, for a shorter
       compile. The unit runs take seconds, so their models are not
       optimized. The governor's coverage model compiled in 40% less
       processor time at ``-O0`` than at ``-O1``, and its run took 3.5 s
       instead of 0.9 s.
   * - ``OBJCACHE=ccache`` on the make command, where ``ccache`` is installed
     - Every model compiles the same Verilator runtime, and the top-level
       models the same libraries, which ccache then compiles once in a run.
       The cache is ``build/tests/ccache`` unless ``CCACHE_DIR`` is set.

The top-level testbench (``fz_top_tb``) links the test node (``fz_node``) and
the tile model's arithmetic core (``fz_tile_core``) as Verilator libraries of
their own. The runner Verilates and compiles each of them once with
``--cc --lib-create`` and the options above, from the module's own files and the
shared files it needs (both listed in ``dv/run_tests.py``), and prints a
``BUILD`` line for each. The testbench's own build then reads the library's
wrapper in place of the module's files, and the node's bound checker is
compiled into its library. Every node and core instance runs the same compiled
model, so the large build takes far less memory than one flat model. ``--flat``
builds every model whole.

A library's wrapper presents every output as combinational from every input.
The node and the tile core therefore appear to close combinational loops with
the hub and the tile model, and Verilator reports them as ``UNOPTFLAT``.
``dv/verilator_libraries.vlt`` waives that warning on the wrappers and on the
nets next to them, only in the builds that link the libraries. The model
settles such a loop by evaluating it again. Real loops in the RTL are refused
by ``make elab``, and a build with ``--flat`` reports every loop.

A module built as a library must follow these rules:

* It holds no delay, because Verilator refuses a library built with
  ``--timing`` that has one.
* Nothing outside it reaches inside by a hierarchical name, because only its
  ports cross the library's boundary. Checkers are bound inside the library.
* Clocks that it derives inside (the node's gated clock) must not rise in its
  first evaluation, which runs before the testbench has driven its ports.

A library runs in the testbench's simulation context, so its assertions stop
the run and it takes ``+verilator+seed+N`` and ``+verilator+rand+reset+2``
from the command line. The tile core starts from random values as in a flat
model. The node library is built with ``--x-initial fast`` and starts from
zero. With random values its gated clock could rise in that first evaluation
while its reset input was still high, and the node's checkers then failed on
the random state (seed 2 of every small top-level manifest). The node's random
start is exercised by its own unit testbench, which builds it flat.

Coverage points inside a library land in the testbench's coverage file with
the instance names of the testbench. The coverage runs of the small build's
top-level part show the node's files in the merged figures. A coverage build
must give ``--coverage`` to the library builds too, which the runner's shared
Verilator options do.

Verilator's own hierarchical Verilation (``--hierarchical``) is not used. It
binds the node's checker into the block's wrapper in the testbench's build,
where the checked signals do not exist, and it refuses a checker that reaches
into the block from a submodule.

A testbench may waive one warning kind where the warning is part of the test,
with its reason written beside the waiver. A warning that Verilator reports on
the RTL line of a register the testbench deposits is waived in a
``verilator_config`` block at the end of that testbench, guarded by
``VERILATOR`` and matched to the register's name (``tb_regs`` deposits the
cycle and error counters).

Drive the inputs of a new testbench a little after the active clock edge,
because a value driven on the edge races with the flops under Verilator. Set
an asynchronous reset high at time 0 and pull it low a little later, as
``fz_top_tb`` does for ``rst_n``. Verilator is two-state, so a reset that
starts at a random 0 and is set to 0 gives no falling edge, and the flops it
resets keep their random values until their first clock edge. ``trst_n`` of
``fz_top_tb`` still starts at 0 (see the known issues).

The state of every manifest under Verilator is listed in the known issues
chapter, under checks that do not pass yet.

Cases not built yet
-------------------

The abort of a paused MBIST engine is not reached at the top level. The
completion timeout does not run for a paused stream, and a pausing stream
reaches ``PAUSED`` within a few cycles of its pause marker, so no abort marker
meets a paused engine there. The node test covers it against forced engine
outputs.

Cover points
------------

Each cover point is a ``cover property`` in a cover module under
``dv/coverage``, bound to the unit that sees the event. Only the coverage
builds of ``make coverage`` contain these modules, so they add nothing to the
plain test runs. ``dv/coverage/cover_points.txt`` groups the properties, and
a group passes when every one of its properties is built into at least one
model and is hit in at least one passing run. A property counts only after the
first reset of its unit has ended, because every flop starts from a random
value in these runs. The coverage chapter gives the
counts of the last run.

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Group
     - Sampled in
     - Hit when
   * - ``ingress_class``
     - port bridge
     - A header of each class 0 to 7 is taken on ``s_axis``. Classes 5 to 7
       are sent only as malformed packets.
   * - ``egress_class``
     - port bridge
     - A header of class 6 leaves on ``m_axis``, the only class that egress
       carries.
   * - ``ingress_error``
     - port bridge, stream intake
     - Each drop cause of AXI4-Stream ingress fires (bad length, class,
       coordinate, rectangle and tag), a TAP packet is abandoned, and stream
       control drops a bad command and data for a stream that is not open.
   * - ``response_subtype``
     - response sink, port bridge
     - A response of each node subtype (fail, read data, write acknowledge,
       done, repair loaded, paused) arrives from the mesh, and each subtype
       that egress carries (fail, read data, write acknowledge, tester credit,
       event) leaves on ``m_axis``.
   * - ``divisor``
     - node shifter
     - A scan setup marker is applied with each divisor from 2 to 16.
   * - ``record_format``
     - node shifter
     - A scan setup marker is applied with the compare format and with the
       load-only format.
   * - ``lost_strobe``
     - node shifter
     - A shift slot finds no record and loses its strobe.
   * - ``fail_queue_hold``
     - node shifter
     - A full fail queue holds a slot.
   * - ``fail_log_overflow``
     - node compare
     - A fail arrives after the fail log limit.
   * - ``capture_timeout``
     - node capture
     - A capture request times out.
   * - ``repair_order``
     - node repair loader
     - The three repair packets of a tile complete in each of the six
       orders.
   * - ``held_without_credit``
     - stream intake
     - A data packet of an open stream waits at the head of intake because
       its stream has no free slot.
   * - ``egress_drop``
     - response sink
     - A fail entry or write acknowledge is dropped for lack of egress room.
   * - ``open_rejected``
     - stream intake
     - An OPEN is rejected.
   * - ``completion_timeout``
     - governor
     - The completion timeout of a stream expires.
   * - ``reset_in_packet``
     - port bridge, TAP injection
     - ``rst_n`` falls inside an ingress packet on ``s_axis``, inside an
       egress packet on ``m_axis`` and inside a TAP packet at the bridge, and
       ``trst_n`` falls inside a packet being injected through the TAP.
