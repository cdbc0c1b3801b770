// Governor admission in age order

module fz_governor_admit
  import fz_pkg::*;
(
  input  logic                             clk,
  input  logic                             rst_n,

  // Streams whose weight is known, oldest first
  input  logic                             weight_valid,
  output logic                             weight_ready,
  input  logic [STREAM_W-1:0]              weight_stream,

  // Admission stopped (before repair-done, while the budget comes down, or while a paused
  // stream waits to resume)
  input  logic                             gov_admit_hold,

  // Streams passed over for AGE_LIMIT admissions
  input  logic [STREAMS-1:0]               gov_aged,

  // Stream parameters
  input  fz_mcast_addr_t [STREAMS-1:0]     gov_addr,
  input  logic [STREAMS-1:0][BUDGET_W-1:0] gov_weight,

  // Budget
  input  logic [BUDGET_W:0]                gov_charged_total,
  input  logic [BUDGET_W-1:0]              gov_live_budget,

  // Tile table
  input  logic [NUM_TILES-1:0][3:0]        tiles_type,
  input  logic [NUM_TILES-1:0]             tiles_type_valid,
  input  logic [NUM_TILES-1:0]             tiles_busy,
  input  logic [NUM_TILES-1:0]             tiles_paused,

  // Admission
  output logic                             admit_valid,
  output logic [STREAM_W-1:0]              admit_stream,
  output logic [NUM_TILES-1:0]             admit_set,

  // Aged stream examined, flagged when it cannot block
  output logic                             admit_flag_valid,
  output logic [STREAM_W-1:0]              admit_flag_stream,
  output logic                             admit_flag_value
);

  logic [STREAM_W-1:0]   next_q [STREAMS];
  logic [STREAM_W-1:0]   prev_q [STREAMS];
  logic [STREAMS-1:0]    listed_q;
  logic [STREAM_W-1:0]   head_q;
  logic [STREAM_W-1:0]   tail_q;
  logic                  cursor_valid_q;
  logic [STREAM_W-1:0]   cursor_q;

  logic                  check_valid_q;
  logic [STREAM_W-1:0]   check_stream_q;
  logic [NUM_TILES-1:0]  check_set_q;
  logic [BUDGET_W-1:0]   check_weight_q;
  logic                  check_aged_q;

  logic [NUM_TILES-1:0]  cursor_set;
  fz_mcast_addr_t        cursor_addr;
  logic                  list_empty;
  logic                  insert;
  logic                  remove;
  logic                  conflict;
  logic                  fits;
  logic [BUDGET_W+1:0]   needed;
  logic                  cursor_at_tail;
  logic [STREAM_W-1:0]   remove_next;
  logic [STREAM_W-1:0]   remove_prev;
  logic                  remove_is_head;
  logic                  remove_is_tail;
  logic                  list_single;
  logic                  flagged;
  logic                  block;

  assign list_empty = (listed_q == '0);

  // Tile set of the stream under the cursor
  assign cursor_addr = gov_addr[cursor_q];

  always_comb begin
    for (int tile = 0; tile < NUM_TILES; tile++) begin
      logic [COORD_W-1:0] tx;
      logic [COORD_W-1:0] ty;
      tx = COORD_W'(tile % TILE_GRID_DIM);
      ty = COORD_W'(tile / TILE_GRID_DIM);
      cursor_set[tile] = (tx >= cursor_addr.tx0) && (tx <= cursor_addr.tx1)
                      && (ty >= cursor_addr.ty0) && (ty <= cursor_addr.ty1)
                      && tiles_type_valid[tile]
                      && ((cursor_addr.tile_type == TILE_TYPE_ANY)
                          || (tiles_type[tile] == cursor_addr.tile_type));
    end
  end

  // Second stage: check against the live busy map and totals
  assign conflict = ((check_set_q & tiles_busy) != '0);
  assign needed = (BUDGET_W + 2)'(gov_charged_total) + (BUDGET_W + 2)'(check_weight_q);
  assign fits = (needed <= (BUDGET_W + 2)'(gov_live_budget));
  assign remove = check_valid_q && listed_q[check_stream_q] && !gov_admit_hold && !conflict && fits;

  // An aged stream that is not admitted sends the walk back to the oldest stream, unless it
  // is over the live budget or needs a tile of a paused stream
  assign flagged = (check_weight_q > gov_live_budget) || ((check_set_q & tiles_paused) != '0);
  assign block = check_valid_q && listed_q[check_stream_q] && check_aged_q && !flagged && !remove;

  assign admit_flag_valid = check_valid_q && listed_q[check_stream_q];
  assign admit_flag_stream = check_stream_q;
  assign admit_flag_value = check_aged_q && flagged && !remove;

  assign admit_valid = remove;
  assign admit_stream = check_stream_q;
  assign admit_set = check_set_q;

  // Insert only in cycles without a removal
  assign insert = weight_valid && !remove;
  assign weight_ready = insert;

  assign remove_next = next_q[check_stream_q];
  assign remove_prev = prev_q[check_stream_q];
  assign remove_is_head = (head_q == check_stream_q);
  assign remove_is_tail = (tail_q == check_stream_q);
  assign list_single = remove_is_head && remove_is_tail;
  assign cursor_at_tail = (cursor_q == tail_q);

  // Age-ordered list of queued streams
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      listed_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      for (int stream = 0; stream < STREAMS; stream++) begin
        next_q[stream] <= '0;
        prev_q[stream] <= '0;
      end
    end else if (remove) begin
      listed_q[check_stream_q] <= 1'b0;
      if (remove_is_head) begin
        head_q <= remove_next;
      end else begin
        next_q[remove_prev] <= remove_next;
      end
      if (remove_is_tail) begin
        tail_q <= remove_prev;
      end else begin
        prev_q[remove_next] <= remove_prev;
      end
    end else if (insert) begin
      listed_q[weight_stream] <= 1'b1;
      tail_q <= weight_stream;
      if (list_empty) begin
        head_q <= weight_stream;
      end else begin
        next_q[tail_q] <= weight_stream;
        prev_q[weight_stream] <= tail_q;
      end
    end
  end

  // Cursor walks the list one stream per cycle and starts over after an admission
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cursor_valid_q <= 1'b0;
      cursor_q <= '0;
    end else if (remove) begin
      cursor_valid_q <= !list_single;
      cursor_q <= remove_is_head ? remove_next : head_q;
    end else if (block) begin
      cursor_q <= head_q;
    end else if (!cursor_valid_q) begin
      cursor_valid_q <= insert || !list_empty;
      cursor_q <= list_empty ? weight_stream : head_q;
    end else begin
      cursor_q <= cursor_at_tail ? head_q : next_q[cursor_q];
    end
  end

  // First stage: tile set and weight of the cursor stream
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid_q <= 1'b0;
      check_stream_q <= '0;
      check_weight_q <= '0;
      check_aged_q <= 1'b0;
    end else begin
      check_valid_q <= cursor_valid_q && !remove && !block && listed_q[cursor_q];
      check_stream_q <= cursor_q;
      check_weight_q <= gov_weight[cursor_q];
      check_aged_q <= gov_aged[cursor_q];
    end
  end

  always_ff @(posedge clk) begin
    check_set_q <= cursor_set;
  end

endmodule
