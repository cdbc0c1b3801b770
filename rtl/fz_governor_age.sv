// Governor age matrix and age-ordered picks

module fz_governor_age
  import fz_pkg::*;
(
  input  logic                     clk,
  input  logic                     rst_n,

  // Stream opened, youngest from now on
  input  logic                     stream_gov_open_valid,
  input  logic [STREAM_W-1:0]      stream_gov_open_stream,

  // Youngest of the pause candidates, oldest of the resume candidates
  input  logic [STREAMS-1:0]       age_pause_candidate,
  output logic [STREAMS-1:0]       age_pause_youngest,
  input  logic [STREAMS-1:0]       age_resume_candidate,
  output logic [STREAMS-1:0]       age_resume_oldest,

  // Oldest stream the admission walk has still to examine
  input  logic [STREAMS-1:0]       admit_age_candidate,
  output logic [STREAMS-1:0]       age_admit_pick,

  // Streams older than an admitted one
  input  logic [STREAMS-1:0]       age_admit_onehot,
  output logic [STREAMS-1:0]       age_admit_older
);

  // older_q[a][b] is set when stream a was opened before stream b
  logic [STREAMS-1:0][STREAMS-1:0] older_q;

  for (genvar row = 0; row < STREAMS; row++) begin : g_row
    logic                open_row;
    logic [STREAMS-1:0]  column_older;

    assign open_row = stream_gov_open_valid && (stream_gov_open_stream == STREAM_W'(row));

    // Update one row and one column per OPEN
    for (genvar column = 0; column < STREAMS; column++) begin : g_column
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          older_q[row][column] <= 1'b0;
        end else if (open_row) begin
          older_q[row][column] <= 1'b0;
        end else if (stream_gov_open_valid && (stream_gov_open_stream == STREAM_W'(column))) begin
          older_q[row][column] <= 1'b1;
        end
      end
      assign column_older[column] = older_q[column][row];
    end

    // Pick by age
    assign age_pause_youngest[row] = age_pause_candidate[row]
                                  && ((older_q[row] & age_pause_candidate) == '0);
    assign age_resume_oldest[row] = age_resume_candidate[row]
                                 && ((column_older & age_resume_candidate) == '0);
    assign age_admit_pick[row] = admit_age_candidate[row]
                              && ((column_older & admit_age_candidate) == '0);
    assign age_admit_older[row] = ((older_q[row] & age_admit_onehot) != '0);
  end

endmodule
