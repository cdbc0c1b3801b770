// Fitzroy-PSN shared definitions

package fz_pkg;

  // Build selection
  typedef enum logic {
    BUILD_LARGE = 1'b0,
    BUILD_SMALL = 1'b1
  } fz_build_e;

`ifdef FZ_SMALL
  localparam fz_build_e BUILD = BUILD_SMALL;
`else
  localparam fz_build_e BUILD = BUILD_LARGE;
`endif

  localparam bit IS_SMALL = (BUILD == BUILD_SMALL);

  // Build sizes. The governor proof runs on a 2 x 2 grid with four streams.
`ifdef FZ_PROOF
  localparam int unsigned MESH_DIM = 2;
`else
  localparam int unsigned MESH_DIM = IS_SMALL ? 4 : 8;
`endif
  localparam int unsigned ROUTER_SPAN = IS_SMALL ? 1 : 2;
  localparam int unsigned NODES_PER_ROUTER = ROUTER_SPAN * ROUTER_SPAN;
  localparam int unsigned TILE_GRID_DIM = MESH_DIM * ROUTER_SPAN;
  localparam int unsigned NUM_TILES = TILE_GRID_DIM * TILE_GRID_DIM;
  localparam int unsigned NUM_ROUTERS = MESH_DIM * MESH_DIM;
  localparam int unsigned FUSE_WORDS = IS_SMALL ? 256 : 1024;
  localparam int unsigned FUSE_ADDR_W = $clog2(FUSE_WORDS);
  localparam int unsigned FUSE_BIT_ADDR_W = FUSE_ADDR_W + 5;
  localparam int unsigned MEMS_PER_TILE = 16;
  localparam int unsigned MERGE_RECORDS = NUM_TILES * MEMS_PER_TILE;
  localparam int unsigned TILE_INDEX_W = $clog2(NUM_TILES);
  localparam int unsigned GRID_COORD_W = $clog2(TILE_GRID_DIM);
  localparam int unsigned ROUTER_COORD_W = $clog2(MESH_DIM);

  // Controller sizes
`ifdef FZ_PROOF
  localparam int unsigned STREAMS = 4;
`else
  localparam int unsigned STREAMS = 64;
`endif
  localparam int unsigned STREAM_W = $clog2(STREAMS);
  localparam int unsigned STREAM_BUF_WORDS = 2048;
  localparam int unsigned STREAM_REGION_FLITS = 32;
  localparam int unsigned STREAM_START_CREDITS = 4;
  localparam int unsigned EGRESS_WORDS = 64;
  localparam int unsigned READ_TIMEOUT_CYCLES = 1 << 20;
  // The governor proofs narrow the budget and weights, whose 17-bit sums the solvers cannot decide
`ifdef FZ_PROOF_NARROW
  localparam int unsigned WEIGHT_W = 2;
  localparam int unsigned BUDGET_W = 5;
`else
  localparam int unsigned WEIGHT_W = 8;
  localparam int unsigned BUDGET_W = 16;
`endif
  localparam int unsigned APB_ADDR_W = 16;

  // Reset retiming stages at the boundary of every laid-out block
  // Every block takes the same count, so every node leaves reset in one cycle.
  localparam int unsigned BLOCK_RESET_STAGES = 1;

  // Link and flit
  localparam int unsigned FLIT_W = 32;
  localparam int unsigned COORD_W = 4;
  localparam int unsigned MAX_PKT_FLITS = 8;
  localparam int unsigned MAX_PAYLOAD_FLITS = MAX_PKT_FLITS - 1;

  localparam int unsigned NUM_VCS = 4;
  localparam int unsigned VC_W = 2;
  localparam logic [VC_W-1:0] VC_UNICAST = 2'd0;
  localparam logic [VC_W-1:0] VC_ESCAPE = 2'd1;
  localparam logic [VC_W-1:0] VC_MCAST = 2'd2;
  localparam logic [VC_W-1:0] VC_RESP = 2'd3;

  // Size the VC buffers for the credit loop
  // A credit leaves a router or hub from a register, so the loop from a grant to
  // the next grant on the same slot is 5 cycles. A buffer at least that deep
  // carries one flit per cycle, and the multicast VC adds one whole packet.
  localparam int unsigned CREDIT_LOOP = 5;
  localparam int unsigned UNICAST_DEPTH = CREDIT_LOOP;
  localparam int unsigned ESCAPE_DEPTH = CREDIT_LOOP;
  localparam int unsigned MCAST_DEPTH = MAX_PKT_FLITS + CREDIT_LOOP;
  localparam int unsigned RESP_DEPTH = CREDIT_LOOP;
  localparam int unsigned CREDIT_W = 4;

  function automatic int unsigned vc_depth(input int unsigned vc);
    case (vc)
      0: return UNICAST_DEPTH;
      1: return ESCAPE_DEPTH;
      2: return MCAST_DEPTH;
      default: return RESP_DEPTH;
    endcase
  endfunction

  // Router ports
  localparam int unsigned NUM_PORTS = 5;
  localparam int unsigned NUM_MESH_PORTS = 4;
  localparam int unsigned PORT_NORTH = 0;
  localparam int unsigned PORT_EAST = 1;
  localparam int unsigned PORT_SOUTH = 2;
  localparam int unsigned PORT_WEST = 3;
  localparam int unsigned PORT_LOCAL = 4;

  typedef struct packed {
    logic              valid;
    logic [VC_W-1:0]   vc;
    logic              head;
    logic              tail;
    logic [FLIT_W-1:0] data;
  } fz_flit_t;

  typedef logic [NUM_VCS-1:0] fz_credit_t;

  // Packet classes
  typedef enum logic [2:0] {
    CLASS_STREAM    = 3'd0,
    CLASS_SCAN      = 3'd1,
    CLASS_MC_WRITE  = 3'd2,
    CLASS_UC_WRITE  = 3'd3,
    CLASS_UC_READ   = 3'd4,
    CLASS_REPAIR    = 3'd5,
    CLASS_RESPONSE  = 3'd6,
    CLASS_SPARE     = 3'd7
  } fz_class_e;

  typedef struct packed {
    fz_class_e            pkt_class;
    logic [2:0]           length;
    logic [19:0]          addressing;
    logic [STREAM_W-1:0]  stream;
  } fz_header_t;

  typedef struct packed {
    logic [COORD_W-1:0] tx0;
    logic [COORD_W-1:0] ty0;
    logic [COORD_W-1:0] tx1;
    logic [COORD_W-1:0] ty1;
    logic [3:0]         tile_type;
  } fz_mcast_addr_t;

  localparam logic [3:0] TILE_TYPE_ANY = 4'hf;

  typedef struct packed {
    logic [COORD_W-1:0] tx;
    logic [COORD_W-1:0] ty;
    logic [11:0]        field;
  } fz_ucast_addr_t;

  // Register access field of write and read classes
  typedef struct packed {
    logic       ack;
    logic [2:0] count;
    logic [7:0] addr;
  } fz_reg_field_t;

  // Repair field: offset of the packet's first payload word in the repair field
  localparam int unsigned REPAIR_FIELD_BITS = 640;
  localparam int unsigned REPAIR_FIELD_WORDS = 20;
  localparam int unsigned REPAIR_RECORD_BITS = 40;
  localparam int unsigned SIGNATURE_BITS = 704;
  localparam int unsigned SIGNATURE_WORDS = 22;

  // Response field
  typedef enum logic [3:0] {
    RESP_FAIL          = 4'd0,
    RESP_READ_DATA     = 4'd1,
    RESP_WRITE_ACK     = 4'd2,
    RESP_DONE          = 4'd3,
    RESP_REPAIR_LOADED = 4'd4,
    RESP_PAUSED        = 4'd5,
    RESP_CREDIT        = 4'd8,
    RESP_EVENT         = 4'd9
  } fz_resp_e;

  typedef struct packed {
    fz_resp_e   subtype;
    logic [7:0] aux;
  } fz_resp_field_t;

  // TAP identification code: version 1, part 0x465a, no manufacturer code
  localparam logic [31:0] TAP_IDCODE = 32'h1465a001;

  // TAP instructions
  localparam int unsigned TAP_IR_W = 4;
  localparam logic [TAP_IR_W-1:0] TAP_IR_IDCODE = 4'h1;
  localparam logic [TAP_IR_W-1:0] TAP_IR_REG_ACCESS = 4'h8;
  localparam logic [TAP_IR_W-1:0] TAP_IR_INJECT = 4'h9;
  localparam logic [TAP_IR_W-1:0] TAP_IR_BYPASS = 4'hf;

  // TAP injection FIFO
  localparam int unsigned TAP_FIFO_WORDS = 16;
  localparam int unsigned TAP_DROP_W = 16;

  // Register access data register, as shifted in and as captured
  typedef struct packed {
    logic                  ignored;
    logic                  start;
    logic                  write;
    logic [APB_ADDR_W-1:0] addr;
    logic [31:0]           wdata;
  } fz_tap_access_update_t;

  typedef struct packed {
    logic                  error;
    logic                  busy;
    logic                  write;
    logic [APB_ADDR_W-1:0] addr;
    logic [31:0]           rdata;
  } fz_tap_access_capture_t;

  // Injection data register, as shifted in and as captured
  typedef struct packed {
    logic              push;
    logic              last;
    logic [FLIT_W-1:0] word;
  } fz_tap_inject_update_t;

  typedef struct packed {
    logic                  discarding;
    logic                  open;
    logic [TAP_DROP_W-1:0] dropped;
    logic [7:0]            reserved;
    logic [7:0]            free;
  } fz_tap_inject_capture_t;

  localparam int unsigned TAP_ACCESS_W = $bits(fz_tap_access_update_t);
  localparam int unsigned TAP_INJECT_W = $bits(fz_tap_inject_update_t);

  // Tags of unicast reads issued inside the controller
  localparam logic [STREAM_W-1:0] TAG_INTERNAL = {1'b1, {(STREAM_W - 1) {1'b0}}};

  localparam int unsigned FAIL_PAYLOAD = 2;
  localparam int unsigned DONE_PAYLOAD = 5;

  // Done response payload of an MBIST stream, word 0 lowest
  typedef struct packed {
    logic [31:0] reserved;
    logic [31:0] unrepairable;
    logic [31:0] failing;
    logic [31:0] soft_repaired;
    logic [31:0] tested;
  } fz_mbist_done_t;

  // Stream events on egress
  typedef enum logic [7:0] {
    EVENT_ADMITTED = 8'd1,
    EVENT_PAUSED   = 8'd2,
    EVENT_RESUMED  = 8'd3,
    EVENT_DONE     = 8'd4,
    EVENT_ERROR    = 8'd5,
    EVENT_REJECTED = 8'd6
  } fz_event_e;

  // Stream commands at ingress and markers in the mesh
  typedef enum logic [3:0] {
    CMD_NONE  = 4'd0,
    CMD_OPEN  = 4'd1,
    CMD_CLOSE = 4'd2
  } fz_cmd_e;

  typedef enum logic [3:0] {
    MARKER_NONE   = 4'd0,
    MARKER_SETUP  = 4'd1,
    MARKER_END    = 4'd2,
    MARKER_PAUSE  = 4'd3,
    MARKER_RESUME = 4'd4,
    MARKER_ABORT  = 4'd5
  } fz_marker_e;

  typedef enum logic [1:0] {
    MODE_SCAN  = 2'd0,
    MODE_MBIST = 2'd1
  } fz_mode_e;

  typedef enum logic {
    FORMAT_COMPARE   = 1'b0,
    FORMAT_LOAD_ONLY = 1'b1
  } fz_format_e;

  localparam int unsigned RECORD_BITS = 24;
  localparam int unsigned LOAD_RECORD_BITS = 8;
  localparam int unsigned SCAN_CHANNELS = 8;
  localparam int unsigned DIVISOR_MIN = 2;
  localparam int unsigned DIVISOR_MAX = 16;

  // First payload word of a stream command or marker
  typedef struct packed {
    logic [3:0]          kind;
    fz_mode_e            mode;
    fz_format_e          format;
    logic                compare_en;
    logic                boot;
    logic                soft_repair;
    logic                reserved_hi;
    logic [4:0]          divisor;
    logic [7:0]          reserved_lo;
    logic [WEIGHT_W-1:0] weight;
  } fz_stream_word0_t;

  // Second payload word of a stream command or setup marker
  typedef struct packed {
    logic [15:0] capture_window;
    logic [15:0] shift_count;
  } fz_stream_word1_t;

  localparam int unsigned OPEN_PAYLOAD = 2;
  localparam int unsigned SETUP_PAYLOAD = 2;

  // Tile side of a node
  localparam int unsigned MEM_SELECT_W = 4;
  localparam int unsigned MEM_ADDR_W = 12;
  localparam int unsigned MEM_DATA_W = 72;

  typedef struct packed {
    logic [SCAN_CHANNELS-1:0] scan_in;
    logic                     scan_enable;
    logic                     shift_strobe;
    logic                     capture_req;
    logic [MEM_SELECT_W-1:0]  mem_select;
    logic [MEM_ADDR_W-1:0]    mem_addr;
    logic [MEM_DATA_W-1:0]    mem_wdata;
    logic                     mem_read;
    logic                     mem_write;
    logic                     repair_si;
    logic                     repair_shift;
    logic                     repair_update;
  } fz_tile_ctl_t;

  typedef struct packed {
    logic [SCAN_CHANNELS-1:0] scan_out;
    logic                     capture_ack;
    logic [MEM_DATA_W-1:0]    mem_rdata;
    logic                     repair_so;
    logic [3:0]               tile_type;
  } fz_tile_sts_t;

  // Node registers (word addresses)
  localparam logic [7:0] NODE_REG_ID = 8'h00;
  localparam logic [7:0] NODE_REG_CONTROL = 8'h01;
  localparam logic [7:0] NODE_REG_CAPTURE_OFFSET = 8'h02;
  localparam logic [7:0] NODE_REG_CAPTURE_TIMEOUT = 8'h03;
  localparam logic [7:0] NODE_REG_FAIL_LIMIT = 8'h04;
  localparam logic [7:0] NODE_REG_STATUS = 8'h05;
  localparam logic [7:0] NODE_REG_SCRATCH = 8'h06;
  localparam logic [7:0] NODE_REG_CAPTURE_PERIOD = 8'h07;
  localparam logic [7:0] NODE_REG_SHIFT_SLOTS = 8'h08;
  localparam logic [7:0] NODE_REG_LOST_STROBES = 8'h09;
  localparam logic [7:0] NODE_REG_FAILS = 8'h0a;
  localparam logic [7:0] NODE_REG_OVERFLOWS = 8'h0b;
  localparam logic [7:0] NODE_REG_CAPTURE_ERRORS = 8'h0c;
  localparam logic [7:0] NODE_REG_PATTERNS = 8'h0d;
  localparam logic [7:0] NODE_REG_MBIST_BASE = 8'h20;
  localparam logic [7:0] NODE_REG_SIGNATURE_BASE = 8'h60;

  // Repair record of one memory
  typedef struct packed {
    logic        row1_valid;
    logic [11:0] row1;
    logic        row0_valid;
    logic [11:0] row0;
    logic [6:0]  col1;
    logic [6:0]  col0;
  } fz_repair_record_t;

  // MBIST program and geometry (node register addresses)
  localparam int unsigned MARCH_ELEMENTS = 16;
  localparam int unsigned MARCH_OPS = 6;
  localparam int unsigned MEM_ROWS_MAX = 4096;
  localparam int unsigned MEM_READ_LATENCY = 2;
  localparam logic [7:0] NODE_REG_MARCH_BASE = 8'h20;
  localparam logic [7:0] NODE_REG_MBIST_CONTROL = 8'h30;
  localparam logic [7:0] NODE_REG_MBIST_STATUS = 8'h31;
  localparam logic [7:0] NODE_REG_MBIST_OPS_LO = 8'h32;
  localparam logic [7:0] NODE_REG_GEOMETRY_BASE = 8'h40;
  localparam logic [7:0] NODE_REG_MBIST_LAST = 8'h75;

  typedef enum logic [1:0] {
    MARCH_R0 = 2'd0,
    MARCH_R1 = 2'd1,
    MARCH_W0 = 2'd2,
    MARCH_W1 = 2'd3
  } fz_march_op_e;

  typedef enum logic [1:0] {
    BACKGROUND_SOLID        = 2'd0,
    BACKGROUND_CHECKERBOARD = 2'd1,
    BACKGROUND_ROW_STRIPE   = 2'd2,
    BACKGROUND_COLUMN_STRIPE = 2'd3
  } fz_background_e;

  // One march element register
  typedef struct packed {
    logic [14:0]                        reserved;
    fz_march_op_e [MARCH_OPS-1:0]       ops;
    logic [2:0]                         op_count;
    logic                               fast_row;
    logic                               descending;
  } fz_march_element_t;

  // MBIST control register
  typedef struct packed {
    logic [15:0]    mem_enable;
    logic [8:0]     reserved;
    fz_background_e background;
    logic [4:0]     element_count;
  } fz_mbist_control_t;

  // Geometry register of one memory
  typedef struct packed {
    logic [6:0]  reserved_hi;
    logic [12:0] rows;
    logic [1:0]  reserved_mid;
    logic [1:0]  column_bits;
    logic        reserved_lo;
    logic [6:0]  width;
  } fz_mem_geometry_t;

  // Power-up memory test
  localparam int unsigned TILE_TYPES = 16;
  localparam int unsigned BOOT_BAND_ROWS = IS_SMALL ? 1 : 2;
  localparam int unsigned BOOT_BANDS = TILE_GRID_DIM / BOOT_BAND_ROWS;
  localparam int unsigned BOOT_BAND_TILES = BOOT_BAND_ROWS * TILE_GRID_DIM;
`ifdef FZ_PROOF_NARROW
  localparam int unsigned BOOT_WEIGHT = 1;
`else
  localparam int unsigned BOOT_WEIGHT = 8;
`endif
  localparam logic [BUDGET_W-1:0] BOOT_BUDGET = BUDGET_W'(2 * BOOT_BAND_TILES * BOOT_WEIGHT);

  // Program of one tile type, in the formats of the node's program registers
  typedef struct packed {
    logic [MEMS_PER_TILE-1:0]                mem_enable;
    fz_background_e                          background;
    logic [4:0]                              element_count;
    fz_march_element_t [MARCH_ELEMENTS-1:0]  elements;
    fz_mem_geometry_t [MEMS_PER_TILE-1:0]    geometry;
  } fz_boot_program_t;

  // Boot table: per-tile weight of a band and a program for each tile type
  typedef struct packed {
    logic [WEIGHT_W-1:0]                     weight;
    fz_boot_program_t [TILE_TYPES-1:0]       programs;
  } fz_boot_table_t;

  // Fill one march element register
  function automatic fz_march_element_t march_element(input logic descending,
                                                      input int unsigned count,
                                                      input fz_march_op_e op0,
                                                      input fz_march_op_e op1,
                                                      input fz_march_op_e op2,
                                                      input fz_march_op_e op3,
                                                      input fz_march_op_e op4,
                                                      input fz_march_op_e op5);
    fz_march_element_t element;
    element = '0;
    element.descending = descending;
    element.op_count = 3'(count);
    element.ops[0] = op0;
    element.ops[1] = op1;
    element.ops[2] = op2;
    element.ops[3] = op3;
    element.ops[4] = op4;
    element.ops[5] = op5;
    return element;
  endfunction

  // Run March B over sixteen memories of 1,024 rows of four 72-bit words
  function automatic fz_boot_program_t march_b_program();
    fz_boot_program_t tile_program;
    tile_program = '0;
    tile_program.mem_enable = '1;
    tile_program.background = BACKGROUND_SOLID;
    tile_program.element_count = 5'd5;

    // Leave the unused elements at their register reset value
    for (int element = 0; element < MARCH_ELEMENTS; element++) begin
      tile_program.elements[element] = march_element(1'b0, 1, MARCH_R0, MARCH_R0, MARCH_R0,
                                                     MARCH_R0, MARCH_R0, MARCH_R0);
    end

    // Write the five elements of March B
    tile_program.elements[0] = march_element(1'b0, 1, MARCH_W0, MARCH_R0, MARCH_R0,
                                             MARCH_R0, MARCH_R0, MARCH_R0);
    tile_program.elements[1] = march_element(1'b0, 6, MARCH_R0, MARCH_W1, MARCH_R1,
                                             MARCH_W0, MARCH_R0, MARCH_W1);
    tile_program.elements[2] = march_element(1'b0, 3, MARCH_R1, MARCH_W0, MARCH_W1,
                                             MARCH_R0, MARCH_R0, MARCH_R0);
    tile_program.elements[3] = march_element(1'b1, 4, MARCH_R1, MARCH_W0, MARCH_W1,
                                             MARCH_W0, MARCH_R0, MARCH_R0);
    tile_program.elements[4] = march_element(1'b1, 3, MARCH_R0, MARCH_W1, MARCH_W0,
                                             MARCH_R0, MARCH_R0, MARCH_R0);

    // Give every memory the same geometry
    for (int memory = 0; memory < MEMS_PER_TILE; memory++) begin
      tile_program.geometry[memory].width = 7'(MEM_DATA_W);
      tile_program.geometry[memory].column_bits = 2'd2;
      tile_program.geometry[memory].rows = 13'd1024;
    end
    return tile_program;
  endfunction

  // Give every tile type of the build the same program
  function automatic fz_boot_table_t build_boot_table();
    fz_boot_table_t boot_table;
    boot_table.weight = WEIGHT_W'(BOOT_WEIGHT);
    for (int tile_type = 0; tile_type < TILE_TYPES; tile_type++) begin
      boot_table.programs[tile_type] = march_b_program();
    end
    return boot_table;
  endfunction

  localparam fz_boot_table_t BUILD_BOOT_TABLE = build_boot_table();

  // Check every field against the range of its program register, and one
  // band's weight against the boot budget
  function automatic bit boot_table_valid(input fz_boot_table_t boot_table);
    bit valid;
    fz_boot_program_t tile_program;
    valid = (boot_table.weight != '0) &&
            ((BOOT_BAND_TILES * int'(boot_table.weight)) <= int'(BOOT_BUDGET));
    for (int tile_type = 0; tile_type < TILE_TYPES; tile_type++) begin
      tile_program = boot_table.programs[tile_type];
      if ((tile_program.element_count == 5'd0) ||
          (tile_program.element_count > 5'(MARCH_ELEMENTS))) begin
        valid = 1'b0;
      end
      for (int element = 0; element < MARCH_ELEMENTS; element++) begin
        if ((tile_program.elements[element].op_count == 3'd0) ||
            (tile_program.elements[element].op_count > 3'(MARCH_OPS)) ||
            (tile_program.elements[element].reserved != '0)) begin
          valid = 1'b0;
        end
      end
      for (int memory = 0; memory < MEMS_PER_TILE; memory++) begin
        if ((tile_program.geometry[memory].width == 7'd0) ||
            (tile_program.geometry[memory].width > 7'(MEM_DATA_W)) ||
            (tile_program.geometry[memory].rows == 13'd0) ||
            (tile_program.geometry[memory].rows >
             (13'(MEM_ROWS_MAX) >> tile_program.geometry[memory].column_bits)) ||
            (tile_program.geometry[memory].reserved_hi != '0) ||
            (tile_program.geometry[memory].reserved_mid != '0) ||
            (tile_program.geometry[memory].reserved_lo != '0)) begin
          valid = 1'b0;
        end
      end
    end
    return valid;
  endfunction

  // Stream states in the stream table
  typedef enum logic [2:0] {
    STREAM_FREE     = 3'd0,
    STREAM_QUEUED   = 3'd1,
    STREAM_ADMITTED = 3'd2,
    STREAM_PAUSING  = 3'd3,
    STREAM_PAUSED   = 3'd4,
    STREAM_DONE     = 3'd5,
    STREAM_ERROR    = 3'd6
  } fz_stream_state_e;

  // Controller register map (byte addresses)
  localparam logic [APB_ADDR_W-1:0] REG_ID = 16'h0000;
  localparam logic [APB_ADDR_W-1:0] REG_CONTROL = 16'h0004;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 16'h0008;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 16'h000c;
  localparam logic [APB_ADDR_W-1:0] REG_BUDGET = 16'h0010;
  localparam logic [APB_ADDR_W-1:0] REG_LIVE_BUDGET = 16'h0014;
  localparam logic [APB_ADDR_W-1:0] REG_ADMITTED_WEIGHT = 16'h0018;
  localparam logic [APB_ADDR_W-1:0] REG_PAUSING_WEIGHT = 16'h001c;
  localparam logic [APB_ADDR_W-1:0] REG_AGE_LIMIT = 16'h0020;
  localparam logic [APB_ADDR_W-1:0] REG_STREAM_TIMEOUT = 16'h0024;
  localparam logic [APB_ADDR_W-1:0] REG_CYCLE_LO = 16'h0028;
  localparam logic [APB_ADDR_W-1:0] REG_CYCLE_HI = 16'h002c;
  localparam logic [APB_ADDR_W-1:0] REG_WEIGHT_ACC_LO = 16'h0030;
  localparam logic [APB_ADDR_W-1:0] REG_WEIGHT_ACC_HI = 16'h0034;
  localparam logic [APB_ADDR_W-1:0] REG_FUSE_READ_LATENCY = 16'h0040;
  localparam logic [APB_ADDR_W-1:0] REG_FUSE_PULSE_WIDTH = 16'h0044;
  localparam logic [APB_ADDR_W-1:0] REG_FUSE_RETRY_LIMIT = 16'h0048;
  localparam logic [APB_ADDR_W-1:0] REG_BOOT_TEST_STATUS = 16'h0050;
  localparam logic [APB_ADDR_W-1:0] REG_BOOT_TEST_TILES = 16'h0054;
  localparam logic [APB_ADDR_W-1:0] REG_BOOT_TEST_REPAIRS = 16'h0058;
  localparam logic [APB_ADDR_W-1:0] REG_BOOT_TEST_FIRST_TILE = 16'h005c;
  localparam logic [APB_ADDR_W-1:0] REG_BOOT_TEST_CONTROL = 16'h0060;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_BAD_LENGTH = 16'h0080;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_BAD_CLASS = 16'h0084;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_BAD_COORD = 16'h0088;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_BAD_RECT = 16'h008c;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_BAD_COMMAND = 16'h0090;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_NO_STREAM = 16'h0094;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_BAD_TAG = 16'h0098;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_TAP_ABANDON = 16'h009c;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_EGRESS_DROP = 16'h00a0;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_READ_TIMEOUT = 16'h00a4;
  localparam logic [APB_ADDR_W-1:0] REG_REPAIR_WINDOW = 16'h0400;
  localparam logic [APB_ADDR_W-1:0] REG_TILE_WINDOW = 16'h0800;
  localparam logic [APB_ADDR_W-1:0] REG_STREAM_WINDOW = 16'h1000;
  localparam int unsigned STREAM_WINDOW_STRIDE = 64;

  // Power-up memory test register fields
  localparam int unsigned BOOT_TEST_STATUS_ENABLED_BIT = 0;
  localparam int unsigned BOOT_TEST_STATUS_RUNNING_BIT = 1;
  localparam int unsigned BOOT_TEST_STATUS_DONE_BIT = 2;
  localparam int unsigned BOOT_TEST_STATUS_ABORTED_BIT = 3;
  localparam int unsigned BOOT_TEST_STATUS_EXPIRED_BIT = 4;
  localparam int unsigned BOOT_TEST_STATUS_CLOSED_BIT = 5;
  localparam int unsigned BOOT_TEST_STATUS_UNREPAIRABLE_BIT = 6;
  localparam int unsigned BOOT_TEST_CONTROL_ABORT_BIT = 0;
  localparam int unsigned BOOT_TEST_FIRST_TILE_VALID_BIT = 31;
  localparam int unsigned BOOT_TEST_TILES_TESTED_SHIFT = 0;
  localparam int unsigned BOOT_TEST_TILES_UNTESTED_SHIFT = 16;
  localparam int unsigned BOOT_TEST_REPAIRS_REPAIRED_SHIFT = 0;
  localparam int unsigned BOOT_TEST_REPAIRS_UNREPAIRABLE_SHIFT = 16;
  localparam int unsigned BOOT_TEST_FIRST_TILE_INDEX_SHIFT = 0;
  localparam int unsigned BOOT_TEST_COUNT_WIDTH = 16;
  localparam int unsigned BOOT_TEST_INDEX_WIDTH = 8;
  localparam int unsigned IRQ_BOOT_TEST_DONE_BIT = 6;

  // Power-up memory test registers as the register file shows them
  typedef struct packed {
    logic                    enabled;
    logic                    running;
    logic                    done;
    logic                    aborted;
    logic                    expired;
    logic                    closed;
    logic                    unrepairable;
    logic [15:0]             tiles_tested;
    logic [15:0]             tiles_untested;
    logic [15:0]             tiles_repaired;
    logic [15:0]             tiles_unrepairable;
    logic                    first_tile_valid;
    logic [TILE_INDEX_W-1:0] first_tile;
  } fz_boot_test_status_t;

  // Fuse sessions
  localparam logic [7:0] FUSE_MARKER = 8'ha5;
  localparam int unsigned FUSE_LENGTH_W = 11;
  localparam int unsigned FUSE_MASK_WORDS = (NUM_TILES + 31) / 32;
  localparam int unsigned FUSE_BOOT_READ_LATENCY = 2;
  localparam int unsigned LZ_WINDOW = 256;
  localparam int unsigned LZ_MATCH_MIN = 3;
  localparam int unsigned LZ_MATCH_MAX = 34;
  localparam int unsigned LZ_LITERAL_BITS = 9;
  localparam int unsigned LZ_MATCH_BITS = 14;
  localparam int unsigned COMP_READ_TIMEOUT = 4096;
  localparam int unsigned REPAIR_FIELD_BYTES = REPAIR_FIELD_BITS / 8;
  localparam logic [31:0] FUSE_CRC_POLY = 32'hedb88320;

  typedef struct packed {
    logic [7:0]               marker;
    logic                     reserved;
    logic [FUSE_LENGTH_W-1:0] length_copy;
    logic [FUSE_LENGTH_W-1:0] length;
    logic                     commit;
  } fz_fuse_header_t;

  // Repair window: compressor and programmer below 0x0500, fuse reader from 0x0500
  localparam logic [APB_ADDR_W-1:0] REG_PROG_CONTROL = 16'h0400;
  localparam logic [APB_ADDR_W-1:0] REG_PROG_STATUS = 16'h0404;
  localparam logic [APB_ADDR_W-1:0] REG_PROG_SESSION_WORDS = 16'h0408;
  localparam logic [APB_ADDR_W-1:0] REG_PROG_TOKEN_BITS = 16'h040c;
  localparam logic [APB_ADDR_W-1:0] REG_PROG_RETRIES = 16'h0410;
  localparam logic [APB_ADDR_W-1:0] REG_PROG_NEXT_FREE = 16'h0414;
  localparam logic [APB_ADDR_W-1:0] REG_PROG_ENCODE_BYTES = 16'h0418;
  localparam logic [APB_ADDR_W-1:0] REG_PROG_ENCODE_CYCLES = 16'h041c;
  localparam logic [APB_ADDR_W-1:0] REG_PROG_SESSION_TILES = 16'h0420;
  localparam logic [APB_ADDR_W-1:0] REG_BOOT_STATUS = 16'h0500;
  localparam logic [APB_ADDR_W-1:0] REG_BOOT_SESSIONS = 16'h0504;
  localparam logic [APB_ADDR_W-1:0] REG_BOOT_NEXT_FREE = 16'h0508;
  localparam logic [APB_ADDR_W-1:0] REG_BOOT_READ_WORDS = 16'h050c;
  localparam logic [APB_ADDR_W-1:0] REG_MERGE_FLAGS = 16'h0600;

  // Controller configuration, from the register file
  typedef struct packed {
    logic                irq_enable;
    logic [BUDGET_W-1:0] budget;
    logic [7:0]          age_limit;
    logic [31:0]         stream_timeout;
    logic [3:0]          fuse_read_latency;
    logic [15:0]         fuse_pulse_width;
    logic [3:0]          fuse_retry_limit;
  } fz_ctrl_cfg_t;

  // Controller status, to the register file
  typedef struct packed {
    logic [BUDGET_W-1:0] live_budget;
    logic [BUDGET_W-1:0] admitted_weight;
    logic [BUDGET_W-1:0] pausing_weight;
    logic                budget_pending;
    logic                repair_done;
    logic                admission_held;
    logic                stream_flagged;
    logic                stream_error;
    logic                boot_bad_session;
    logic                boot_truncated;
    logic                merge_flagged;
    logic                prog_busy;
  } fz_ctrl_status_t;

  // Ingress error events, one cycle each
  typedef struct packed {
    logic bad_length;
    logic bad_class;
    logic bad_coord;
    logic bad_rect;
    logic bad_tag;
    logic tap_abandon;
  } fz_ingress_errors_t;

  // Ingress error events of both sources, counted together
  typedef struct packed {
    fz_ingress_errors_t axi;
    fz_ingress_errors_t tap;
  } fz_bridge_errors_t;

  typedef struct packed {
    logic bad_command;
    logic no_stream;
  } fz_stream_errors_t;

  // Internal register port: valid is held until ready, which lasts one cycle
  typedef struct packed {
    logic                  valid;
    logic                  write;
    logic [APB_ADDR_W-1:0] addr;
    logic [31:0]           wdata;
  } fz_reg_req_t;

  typedef struct packed {
    logic        ready;
    logic        error;
    logic [31:0] rdata;
  } fz_reg_rsp_t;

  // Message generated inside the controller and packed for egress
  typedef struct packed {
    fz_resp_e            subtype;
    logic [7:0]          aux;
    logic [STREAM_W-1:0] stream;
    logic                has_payload;
    logic [31:0]         payload;
  } fz_egress_msg_t;

  // Flags of at least one to four set bits below each position
  typedef struct packed {
    logic [MEM_DATA_W-1:0] four;
    logic [MEM_DATA_W-1:0] three;
    logic [MEM_DATA_W-1:0] two;
    logic [MEM_DATA_W-1:0] one;
  } fz_count_below_t;

  // Count the set bits below each position up to four. The counts form a
  // log-depth prefix tree of threshold flags, because a carry chain through
  // the vector did not fit the clock. Narrower vectors are zero-extended, and
  // synthesis drops the flags a caller leaves unused.
  function automatic fz_count_below_t count_below(input logic [MEM_DATA_W-1:0] bits);
    logic [MEM_DATA_W-1:0] one;
    logic [MEM_DATA_W-1:0] two;
    logic [MEM_DATA_W-1:0] three;
    logic [MEM_DATA_W-1:0] four;
    logic [MEM_DATA_W-1:0] one_next;
    logic [MEM_DATA_W-1:0] two_next;
    logic [MEM_DATA_W-1:0] three_next;
    logic [MEM_DATA_W-1:0] four_next;
    fz_count_below_t below;
    one   = bits;
    two   = '0;
    three = '0;
    four  = '0;

    // Merge each position with the one a span below, whole words at a time.
    // Written as shifts rather than a loop over bits, so that a simulator
    // does not unroll thousands of bit assignments at every call.
    for (int span = 1; span < MEM_DATA_W; span = span * 2) begin
      one_next   = one | (one << span);
      two_next   = two | (two << span) | (one & (one << span));
      three_next = three | (three << span) | (two & (one << span)) | (one & (two << span));
      four_next  = four | (four << span) | (three & (one << span)) | (two & (two << span))
                 | (one & (three << span));
      one        = one_next;
      two        = two_next;
      three      = three_next;
      four       = four_next;
    end
    below.one   = {one[MEM_DATA_W-2:0], 1'b0};
    below.two   = {two[MEM_DATA_W-2:0], 1'b0};
    below.three = {three[MEM_DATA_W-2:0], 1'b0};
    below.four  = {four[MEM_DATA_W-2:0], 1'b0};
    return below;
  endfunction

  // Tile coordinates and index
  function automatic logic [TILE_INDEX_W-1:0] tile_index(input logic [COORD_W-1:0] tx,
                                                          input logic [COORD_W-1:0] ty);
    return {ty[GRID_COORD_W-1:0], tx[GRID_COORD_W-1:0]};
  endfunction

  function automatic logic coord_in_build(input logic [COORD_W-1:0] coord);
    return {1'b0, coord} < (COORD_W + 1)'(TILE_GRID_DIM);
  endfunction

  // Stream number of a one-hot stream vector
  function automatic logic [STREAM_W-1:0] onehot_stream(input logic [STREAMS-1:0] onehot);
    logic [STREAM_W-1:0] stream_number;
    stream_number = '0;
    for (int stream = 0; stream < STREAMS; stream++) begin
      if (onehot[stream]) begin
        stream_number |= STREAM_W'(stream);
      end
    end
    return stream_number;
  endfunction

  // Weight of the stream a one-hot vector selects
  function automatic logic [BUDGET_W-1:0] onehot_weight(
      input logic [STREAMS-1:0] onehot, input logic [STREAMS-1:0][BUDGET_W-1:0] weights);
    logic [BUDGET_W-1:0] weight;
    weight = '0;
    for (int stream = 0; stream < STREAMS; stream++) begin
      weight |= weights[stream] & {BUDGET_W{onehot[stream]}};
    end
    return weight;
  endfunction

  // CRC-32 of one fuse word, bits 7:0 first, each byte least significant bit first
  function automatic logic [31:0] fuse_crc_word(input logic [31:0] crc, input logic [31:0] data);
    logic [31:0] value;
    value = crc;
    for (int index = 0; index < 32; index++) begin
      value = (value[0] ^ data[index]) ? ((value >> 1) ^ FUSE_CRC_POLY) : (value >> 1);
    end
    return value;
  endfunction

endpackage
