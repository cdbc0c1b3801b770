// Tile clock controller model

module fz_tile_clock_ctl
  import fz_tile_pkg::*;
#(
    parameter fz_capture_mode_e CAPTURE_MODE  = CAPTURE_NORMAL,
    parameter int unsigned      CAPTURE_DELAY = 4
) (
    input  logic clk,
    input  logic rst_n,
    input  logic capture_req,
    output logic capture_pulse,
    output logic capture_ack
);

  typedef enum logic [2:0] {
    CLOCK_IDLE   = 3'd0,
    CLOCK_IGNORE = 3'd1,
    CLOCK_LATE   = 3'd2,
    CLOCK_WAIT   = 3'd3,
    CLOCK_PULSE  = 3'd4,
    CLOCK_ACK    = 3'd5
  } fz_clock_state_e;

  fz_clock_state_e                        state_q;
  logic             [CAPTURE_DELAY_W-1:0] delay_count_q;

  // Settings, written by configure() from the testbench
  fz_capture_mode_e                       capture_mode;
  logic             [CAPTURE_DELAY_W-1:0] capture_delay;

  // Counts for the testbench
  int unsigned                            request_count;
  int unsigned                            pulse_count;

  initial begin
    capture_mode  = CAPTURE_MODE;
    capture_delay = CAPTURE_DELAY_W'(CAPTURE_DELAY);
  end

  task automatic configure(input fz_capture_mode_e mode, input int unsigned delay);
    if (delay >= (1 << CAPTURE_DELAY_W)) begin
      $error("capture delay %0d does not fit in %0d bits", delay, CAPTURE_DELAY_W);
    end
    capture_mode  = mode;
    capture_delay = CAPTURE_DELAY_W'(delay);
  endtask

  // Answer one request at a time, four-phase
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= CLOCK_IDLE;
      delay_count_q <= '0;
      request_count <= 0;
      pulse_count <= 0;
    end else begin
      case (state_q)
        CLOCK_IDLE: begin
          if (capture_req) begin
            request_count <= request_count + 1;
            case (capture_mode)
              CAPTURE_NORMAL: begin
                state_q <= CLOCK_WAIT;
                delay_count_q <= capture_delay;
              end
              CAPTURE_LATE: state_q <= CLOCK_LATE;
              default: state_q <= CLOCK_IGNORE;
            endcase
          end
        end
        CLOCK_IGNORE: begin
          if (!capture_req) begin
            state_q <= CLOCK_IDLE;
          end
        end
        CLOCK_LATE: begin
          if (!capture_req) begin
            state_q <= CLOCK_WAIT;
            delay_count_q <= capture_delay;
          end
        end
        CLOCK_WAIT: begin
          if (delay_count_q == '0) begin
            state_q <= CLOCK_PULSE;
          end else begin
            delay_count_q <= delay_count_q - 1'b1;
          end
        end
        CLOCK_PULSE: begin
          state_q <= CLOCK_ACK;
          pulse_count <= pulse_count + 1;
        end
        CLOCK_ACK: begin
          if (!capture_req) begin
            state_q <= CLOCK_IDLE;
          end
        end
        default: state_q <= CLOCK_IDLE;
      endcase
    end
  end

  assign capture_pulse = (state_q == CLOCK_PULSE);
  assign capture_ack   = (state_q == CLOCK_ACK);

endmodule
