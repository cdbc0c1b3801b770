Tile model
==========

The tile model stands in for one tile of the chip in simulation. It sits on
the node's tile ports (``fz_tile_ctl_t`` in, ``fz_tile_sts_t`` out) and
contains three parts:

* a scan-wrapped arithmetic core with 304 scan cells in 8 chains of 38,
* a clock controller model that answers capture requests,
* a 640-bit repair chain model.

The arithmetic core is plain synthesizable SystemVerilog built from gates and
prefix cells, so that it can also run as a gate netlist with a stuck-at fault
forced on one net. The clock controller and the repair chain are testbench
models only. The SRAM test port is not modeled yet and ``mem_rdata`` reads
zero.

Files and parameters
--------------------

You compile the model with ``dv/tile/tile.f`` after ``rtl/fz_pkg.sv`` (for
example through ``rtl/fz_common.f``). ``dv/tile/tile_core.f`` lists only the
synthesizable core, with ``fz_tile_core`` as its top.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``fz_tile_model``
     - wrapper with the node-side ports
   * - ``fz_tile_core``
     - scan cells, adder, shifter and multiplier (synthesizable)
   * - ``fz_tile_hc_adder``
     - Han-Carlson adder
   * - ``fz_tile_barrel_shifter``
     - six-level barrel shifter
   * - ``fz_tile_booth_multiplier``
     - radix-4 Booth multiplier with a 4:2 compressor tree
   * - ``fz_tile_clock_ctl``
     - clock controller model (testbench only)
   * - ``fz_tile_repair_chain``
     - repair chain model (testbench only)
   * - ``fz_tile_pkg``
     - widths, the scan cell struct and the capture modes

.. list-table:: Parameters of ``fz_tile_model``
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``TILE_TYPE``
     - 0
     - value driven on ``sts.tile_type``
   * - ``CAPTURE_MODE``
     - ``CAPTURE_NORMAL``
     - clock controller mode after elaboration
   * - ``CAPTURE_DELAY``
     - 4
     - clock controller delay after elaboration, in cycles
   * - ``NETLIST``
     - 0
     - 1 runs the gate netlist of the core (``fz_tile_core_gates``) in place
       of the RTL core

All tile ports are synchronous to ``clk``. ``rst_n`` is an active-low
asynchronous reset.

.. list-table:: Ports used
   :header-rows: 1

   * - Signal
     - Use in the model
   * - ``ctl.scan_in``
     - serial input of chain c on bit c
   * - ``ctl.scan_enable``, ``ctl.shift_strobe``
     - the chains shift at a rising edge where both are 1
   * - ``ctl.capture_req``
     - request to the clock controller
   * - ``ctl.repair_si``, ``ctl.repair_shift``, ``ctl.repair_update``
     - repair chain input, shift and update
   * - ``ctl.mem_*``
     - not used
   * - ``sts.scan_out``
     - cell 0 of chain c on bit c, straight from the flop
   * - ``sts.capture_ack``
     - clock controller acknowledge, decoded from its state register
   * - ``sts.repair_so``
     - cell 0 of the repair chain
   * - ``sts.mem_rdata``
     - always 0
   * - ``sts.tile_type``
     - ``TILE_TYPE``

Arithmetic core
---------------

The core follows the chapter "Functional Units: Integer Arithmetic". Every
unit is built from cells instantiated per bit, and no arithmetic operator is
used.

* The adder is a 32-bit Han-Carlson prefix adder (section "Han-Carlson
  adder"). The carry-in is folded into the generate of bit 0. Five levels of
  Kogge-Stone cells work on the even bits, and one last level completes the
  odd bits, six levels in all.
* The shifter is a 64-bit barrel shifter with six levels of 2:1 multiplexers
  that shift left by 32, 16, 8, 4, 2 and 1 (section "Barrel shifter:
  decomposing the shift amount"). Right shifts reverse the data before and
  after the left shifter (section "Unifying left and right shifts: the
  reversal trick"). Bits that leave one end come back at the other end for
  rotates, and the fill bit enters otherwise.
* The multiplier is a 16 x 16 radix-4 Booth multiplier (section "Radix-4
  Booth encoding table"). Both operands are extended by one bit (sign or
  zero), which gives nine partial product rows of 18 bits. Each row is
  sign-extended to 32 bits, and the increments of the negated rows form a
  tenth row. Three levels of 4:2 compressors (section "Gate-level
  implementation of the 4:2 compressor"), with the carry-out passed sideways
  to the next column, reduce the ten rows to two: rows 0 to 3 and 4 to 7 in
  the first level, their four outputs in the second, and that result with
  row 8 and the increment row in the third. A second 32-bit Han-Carlson adder
  adds the last two rows. Bits above bit 31 are dropped at every step.

Scan cells
----------

The 304 scan cells form one vector V, bit 0 to bit 303. Chain c (0 to 7)
position p (0 to 37) holds V[38c + p]. Position 0 is the cell next to
``scan_out``, so ``sts.scan_out[c]`` is V[38c].

.. list-table:: Fields of V
   :header-rows: 1

   * - Bits of V
     - Field
     - Kind
   * - 31:0
     - ``add_a[31:0]``
     - operand
   * - 63:32
     - ``add_b[31:0]``
     - operand
   * - 64
     - ``add_carry_in``
     - operand
   * - 65
     - ``add_invert_b``
     - operand
   * - 97:66
     - ``add_sum[31:0]``
     - result
   * - 98
     - ``add_carry_out``
     - result
   * - 99
     - ``add_overflow``
     - result
   * - 100
     - ``add_zero``
     - result
   * - 164:101
     - ``shift_data[63:0]``
     - operand
   * - 170:165
     - ``shift_amount[5:0]``
     - operand
   * - 173:171
     - ``shift_mode[2:0]``
     - operand
   * - 237:174
     - ``shift_result[63:0]``
     - result
   * - 253:238
     - ``mul_a[15:0]``
     - operand
   * - 269:254
     - ``mul_b[15:0]``
     - operand
   * - 270
     - ``mul_a_signed``
     - operand
   * - 271
     - ``mul_b_signed``
     - operand
   * - 303:272
     - ``mul_product[31:0]``
     - result

Every field runs from its bit 0 at the lowest position upward. The table
below gives the same map chain by chain.

.. list-table:: Scan cell map
   :header-rows: 1

   * - Chain
     - Positions
     - Cells
   * - 0
     - 0 to 31
     - ``add_a[0]`` to ``add_a[31]``
   * - 0
     - 32 to 37
     - ``add_b[0]`` to ``add_b[5]``
   * - 1
     - 0 to 25
     - ``add_b[6]`` to ``add_b[31]``
   * - 1
     - 26
     - ``add_carry_in``
   * - 1
     - 27
     - ``add_invert_b``
   * - 1
     - 28 to 37
     - ``add_sum[0]`` to ``add_sum[9]``
   * - 2
     - 0 to 21
     - ``add_sum[10]`` to ``add_sum[31]``
   * - 2
     - 22
     - ``add_carry_out``
   * - 2
     - 23
     - ``add_overflow``
   * - 2
     - 24
     - ``add_zero``
   * - 2
     - 25 to 37
     - ``shift_data[0]`` to ``shift_data[12]``
   * - 3
     - 0 to 37
     - ``shift_data[13]`` to ``shift_data[50]``
   * - 4
     - 0 to 12
     - ``shift_data[51]`` to ``shift_data[63]``
   * - 4
     - 13 to 18
     - ``shift_amount[0]`` to ``shift_amount[5]``
   * - 4
     - 19 to 21
     - ``shift_mode[0]`` to ``shift_mode[2]``
   * - 4
     - 22 to 37
     - ``shift_result[0]`` to ``shift_result[15]``
   * - 5
     - 0 to 37
     - ``shift_result[16]`` to ``shift_result[53]``
   * - 6
     - 0 to 9
     - ``shift_result[54]`` to ``shift_result[63]``
   * - 6
     - 10 to 25
     - ``mul_a[0]`` to ``mul_a[15]``
   * - 6
     - 26 to 37
     - ``mul_b[0]`` to ``mul_b[11]``
   * - 7
     - 0 to 3
     - ``mul_b[12]`` to ``mul_b[15]``
   * - 7
     - 4
     - ``mul_a_signed``
   * - 7
     - 5
     - ``mul_b_signed``
   * - 7
     - 6 to 37
     - ``mul_product[0]`` to ``mul_product[31]``

Shift and capture
-----------------

At a rising edge of ``clk`` where ``scan_enable`` and ``shift_strobe`` are
both 1, every chain shifts by one cell: position p takes the value of
position p + 1, and position 37 takes ``scan_in[c]``. A strobe with
``scan_enable`` low does not shift.

A pattern of 38 shift slots therefore loads and unloads in the same order.
The bit driven on ``scan_in[c]`` in slot k (k = 0 for the first slot) ends at
position k, and the bit seen on ``scan_out[c]`` before the edge of slot k is
position k of the contents before the pattern. With another number of slots
S, each chain is still a plain 38-cell shift register: slot k unloads
position k of the old contents while k < 38 (and the bit driven in slot
k - 38 after that), and the bit driven in slot k ends at position
k + 38 - S when that lies in 0 to 37.

A capture happens at a rising edge where the clock controller's capture pulse
is 1 and ``scan_enable`` is 0. The result cells take the values below,
computed from the operand cells as they stand, and the operand cells keep
their values. A capture pulse at an edge where ``scan_enable`` is 1 is
ignored, because shifting takes priority.

Reset clears all 304 cells to 0, so the first pattern after reset unloads
zeros.

Capture results
~~~~~~~~~~~~~~~

Adder (all values unsigned unless stated):

* ``b' = add_invert_b ? ~add_b : add_b`` (32 bits)
* ``T = add_a + b' + add_carry_in`` (33 bits)
* ``add_sum = T[31:0]`` and ``add_carry_out = T[32]``
* ``add_overflow = (add_a[31] == b'[31]) and (add_sum[31] != add_a[31])``,
  the two's complement overflow
* ``add_zero = (add_sum == 0)``

A subtraction ``add_a - add_b`` uses ``add_invert_b = 1`` and
``add_carry_in = 1``.

Shifter, with ``s = shift_amount`` (0 to 63) and ``d = shift_data``. Bit 0 of
``shift_mode`` selects right, bit 1 rotate and bit 2 extend. Extend fills the
vacated bits with the edge bit that is shifted away from, and it has no
effect on rotates.

.. list-table::
   :header-rows: 1

   * - ``shift_mode``
     - Operation
     - ``shift_result``
   * - 0
     - shift left
     - ``d << s``, zeros in
   * - 1
     - shift right
     - ``d >> s``, zeros in
   * - 2, 6
     - rotate left
     - ``(d << s) | (d >> (64 - s))``, ``d`` when s = 0
   * - 3, 7
     - rotate right
     - ``(d >> s) | (d << (64 - s))``, ``d`` when s = 0
   * - 4
     - shift left, extend
     - ``d << s`` with the low s bits equal to ``d[0]``
   * - 5
     - shift right, extend (arithmetic)
     - ``d >> s`` with the high s bits equal to ``d[63]``

Multiplier: ``A`` is ``mul_a`` read as a two's complement number when
``mul_a_signed`` is 1 and as an unsigned number otherwise, and ``B`` is
``mul_b`` read the same way under ``mul_b_signed``. ``mul_product`` is
``(A * B) mod 2^32``. The product fits in 32 bits for every sign choice, so
this is the exact product, signed if either operand is signed.

Predicting ``scan_out``
~~~~~~~~~~~~~~~~~~~~~~~

Let L be the vector loaded by a pattern of 38 slots, that is
``L[38c + k]`` is the bit driven on ``scan_in[c]`` in slot k. If the capture
happens, the chain contents become L with the result fields replaced by the
results computed from the operand fields of L. If no capture happens (the
clock controller does not answer, or its pulse meets ``scan_enable`` high),
the contents stay L. In slot k of the next pattern ``scan_out[c]`` shows bit
``38c + k`` of those contents.

Clock controller
----------------

The clock controller takes one request at a time. It samples
``capture_req`` at every rising edge of ``clk``, and the mode in force when
it takes a request decides how it answers. Below, E0 is the first rising
edge at which an idle controller samples ``capture_req`` as 1, and d is the
programmed delay (0 to 65535 cycles).

.. list-table::
   :header-rows: 1

   * - Mode
     - Answer
   * - ``CAPTURE_NORMAL``
     - The capture pulse is high in the cycle before edge E0 + d + 2, so the
       core captures at that edge, and ``capture_ack`` is 1 from that edge
       on.
   * - ``CAPTURE_NEVER``
     - No capture pulse and no acknowledge. The controller waits for the
       request to fall and is then idle again.
   * - ``CAPTURE_LATE``
     - The controller waits for the request to fall. With Ef the first edge
       that samples ``capture_req`` as 0, it answers as in normal mode with
       Ef in place of E0: capture pulse before edge Ef + d + 2 and
       ``capture_ack`` from that edge.

In every mode ``capture_ack`` stays 1 until the first rising edge that samples
``capture_req`` as 0, and is 0 after that edge. In late mode the request is
already low, so the acknowledge lasts one cycle unless a new request has
been raised meanwhile. A late capture pulse normally meets ``scan_enable``
high, because the node has gone back to shifting, and the core then ignores
it.

If the node raises ``capture_req`` from a flop after edge X, E0 is edge
X + 1, so with delay d the acknowledge is visible after edge X + d + 3. Reset
returns the controller to idle with ``capture_ack`` low, and leaves the mode
and delay as they are.

Settings
~~~~~~~~

The parameters ``CAPTURE_MODE`` and ``CAPTURE_DELAY`` set the mode and delay
at time 0. You change them at run time with the task ``configure_capture``
of the ``fz_tile_model`` instance. The new values apply from the next
request. For example:

.. code-block:: systemverilog

   u_tile.configure_capture(fz_tile_pkg::CAPTURE_LATE, 10);
   g_tile[5].u_tile.configure_capture(fz_tile_pkg::CAPTURE_NORMAL, 0);

The values can also be read as ``u_clock_ctl.capture_mode`` and
``u_clock_ctl.capture_delay`` inside the instance. These counts are public
for checks, and reset clears them:

.. list-table::
   :header-rows: 1

   * - Name in the instance
     - Counts
   * - ``u_clock_ctl.request_count``
     - requests taken
   * - ``u_clock_ctl.pulse_count``
     - capture pulses issued
   * - ``capture_count``
     - capture pulses taken by the core
   * - ``capture_dropped_count``
     - capture pulses ignored because ``scan_enable`` was 1

Repair chain
------------

The repair chain has 640 cells. Position 0 drives ``repair_so``. At a rising
edge where ``repair_shift`` is 1, position i takes the value of position
i + 1 and position 639 takes ``repair_si``. After 640 shifts with repair
field bit 0 sent first, position i holds field bit i. Feeding ``repair_so``
back to ``repair_si`` for 640 shifts reads the field out bit 0 first and
leaves the chain as it was.

At a rising edge where ``repair_update`` is 1, the applied contents take the
chain contents as they were before that edge, so an update on the same edge
as a shift applies the chain without that shift. The testbench reads:

.. list-table::
   :header-rows: 1

   * - Name in the instance
     - Width
     - Meaning
   * - ``repair_applied``
     - 640
     - applied contents, bit i = chain position i = repair field bit i
   * - ``repair_update_count``
     - 32
     - number of updates since reset

Reset clears the chain, the applied contents and the count.

SRAM test port
--------------

The model does not contain memories yet. It ignores ``mem_select``,
``mem_addr``, ``mem_wdata``, ``mem_read`` and ``mem_write``, and drives
``mem_rdata`` to 0. Memory tests therefore cannot pass against this model
until the memory model is added.

Unit test
---------

The manifest ``dv/tile/tile_model.test`` declares the testbench
``fz_tile_model_tb`` (file list ``dv/tile/tile_tb.f``) on seeds 1, 2 and 3
for the test runner behind ``make test``. The testbench also builds and runs
under Verilator. Its expected values come from SystemVerilog operators in the
testbench (``+``, shifts, ``>>>`` and ``*``) and from the cell offsets in
this document, not from the model's own struct. It checks:

* reset values, ``tile_type`` and ``mem_rdata``,
* 512 patterns that cover every shift amount with every mode, then 1,500
  random patterns with corner operands mixed in, each loaded and unloaded
  bit by bit on all 8 chains with random gaps between strobes,
* acknowledge timing in normal mode for delays 0 to 12, and the drop of
  ``capture_ack`` on the first edge after the request falls,
* the never-answer mode (no acknowledge, no capture, the loaded bits come
  back unchanged),
* the late mode with ``scan_enable`` low (capture happens) and while the
  next pattern shifts (capture ignored and counted),
* the repair chain: load, update, circular read-back, and an update on the
  same edge as the last shift,
* a reset in the middle of a load, followed by a shift on the first edge
  after reset.

The core (``dv/tile/tile_core.f``, top ``fz_tile_core``) has been checked by
hand with the synthesis lint for latches, loops and undriven nets.

Gate netlist and diagnosis
--------------------------

The diagnosis runs put a stuck-at fault on the core of one tile in the small
build and compare the fail log that leaves egress with the log that the fault
simulator kyupy predicts.

Netlist
~~~~~~~

``make diag-netlist`` synthesizes the core into
``build/diag/fz_tile_core_gates.v``, module ``fz_tile_core_gates``. The
netlist is a build product and is never committed. It is a flat netlist of
Yosys's one-bit cells (``$_AND_``, ``$_NOT_``, ``$_XOR_``, ``$_BUF_`` and
``$_DFF_PP0_``), which kyupy reads with a cell table of its own primitives
(``dv/diag/gate_model.py``). ``tools/README.rst`` says which synthesis stage
it is and why the mapped netlist is not used.

With ``NETLIST`` set, ``fz_tile_model`` instantiates ``fz_tile_core_gates``
in place of ``fz_tile_core``. The core then sits at ``g_netlist.u_core`` in
the tile model, and the RTL core at ``g_rtl.u_core``. The top-level testbench
sets ``NETLIST`` under ``FZ_TILE_NETLIST`` for tile (2, 1) alone, the tile
that the diagnosis cases stream to, and every other tile runs the RTL core.
The fault forces of ``dv/diag/run_diag.py`` name that tile too, so a build in
which the two disagree fails to elaborate. The two blocks have different
names, because Verilator resolves a hierarchical name into a generate block
before it knows the parameter and finds no netlist gate under a shared name.
The simulation models of the cells are in ``dv/diag/fz_diag_gates.v``. Each data input of a cell passes through a wire
of its own (``a``, ``b``, ``d`` or ``r``), because forcing a port of a cell
instance forces the whole net connected to it.

Faults
~~~~~~

kyupy's fault sites are the lines of its circuit. The fault list of the
netlist is every line that is a net (stem) or one cell input of a net
(branch), both stuck-at values, except the clock, because kyupy's logic
simulation clocks every register in every cycle and has no clock net. The
netlist has 46,200 such faults. ``dv/diag/gen_faults.py`` drew 200 of them
with a fixed seed into ``dv/tests/cases/diag_faults.txt``, which names each
fault by its net, cell and pin. ``make diag-faults`` draws the list again.

The testbench forces a stem on the net, a branch on the pin wire of its cell,
and a stem on a core input port on every cell input that reads the port. The
fault is forced when ``scan_enable`` first rises at the tile after the boot
that precedes its stream, and is released at the next reset. Every cell then
holds 0 from reset, which is also where kyupy starts, and a fault on the reset
net cannot stop the reset that the testbench applies.

Patterns and prediction
~~~~~~~~~~~~~~~~~~~~~~~

The stream of every run goes to tile (2, 1) of the small build:

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
   * - Patterns
     - 16 random loads of all 304 cells, drawn as the reference model draws
       them (seed 1709)
   * - Shift count, divisor, capture window
     - 38, 4, 96 cycles
   * - ``CAPTURE_OFFSET``, ``CAPTURE_TIMEOUT``
     - 4, 48
   * - ``FAIL_LIMIT``
     - 608, the number of slots in the stream
   * - Records
     - scan-in from the load, expected from kyupy's good responses, mask
       ``0xFF``
   * - Egress
     - always ready

Every slot may fail without overflow, and egress drains faster than one node
can log (one entry of three words per slot of four cycles), so a complete log
is expected. A fail entry dropped at egress shows in the stream's egress
drops, which the case checks as zero, and counts as a miss.

kyupy simulates the good core and every faulty core in parallel, cycle by
cycle, in the order the node drives the tile: one cycle with ``scan_enable``
high and no strobe, then for every pattern 38 shifts each followed by one
cycle with ``scan_enable`` high and no strobe, and a window of one idle
cycle, one capture cycle and one idle cycle. The tile sees more idle cycles
than that (three between strobes at divisor 4, and the rest of the window).
An idle cycle holds every cell of the good core, and one idle cycle of a
faulty core gives the same state as several for nearly every fault (a fault
that clears a cell on hold clears it once). ``scan_out`` is sampled in the
cycle of every shift, as the node samples it at the shifting edge. The good
responses are checked against the reference model's tile before any case is
written.

The fail entries follow from the samples by the rule of `Predicting
scan_out`_: cell (chain c, position k) unloaded in pattern q is compared in
shift cycle k on channel c of pattern q, and holds the response captured at
the end of pattern q - 1 (the reset contents for q = 0). Entries of one
pattern and shift cycle are merged over the channels. ``dv/diag/fail_map.py``
holds this rule, and the reference model's node computes the same log from
the same samples as a cross-check.

Runs and results
~~~~~~~~~~~~~~~~

``make diag`` runs one simulation of the whole small build for the
fault-free netlist, and the 200 faults in eight simulations of 25, because
building the simulation takes longer than one stream. For every fault a run
boots the build, sets up the node, sends the stream (stream k + 1 for the
k-th fault of the run) and checks the fail entries in order against kyupy's
prediction, together with the stream's counters and egress drops. A
printer bound into the testbench (``dv/diag/fz_diag_egress_log.sv``) prints
every fail entry, and the runner lists for every miss the cells that were
predicted and not logged and those logged and not predicted. A fault matches
exactly when its run passes and its log equals the prediction. The report is
``build/diag/report.txt``, and the target fails below 95%.

``make test`` runs the subset ``diag_subset`` (faults 0, 20, ..., 180 of the
list) in one simulation, one boot and stream per fault, and fails when any of
them differs. ``make diag-subset`` writes its case first, which ``make test``
does whenever that test is selected.
