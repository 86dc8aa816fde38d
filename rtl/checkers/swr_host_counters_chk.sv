// Counter file checker

module swr_host_counters_chk #(
    parameter int unsigned ROWS = 30,
    parameter int unsigned ROW_W = 5,
    parameter int unsigned PENDING_W = 8
) (
    input logic clk,
    input logic rst_n,

    input logic                            sweep,
    input logic                            first,
    input logic                            s1_first,
    input logic                            s1_valid,
    input logic                            step,
    input logic                            rd_file,
    input logic [ROW_W-1:0]                pointer,
    input logic                            file_re,
    input logic [ROW_W-1:0]                file_raddr,
    input logic                            file_we,
    input logic [ROW_W-1:0]                file_waddr,
    input logic [ ROWS-1:0]                take,
    input logic [ ROWS-1:0][          1:0] row_add,
    input logic [ ROWS-1:0][PENDING_W-1:0] pending,
    input logic [ ROWS-1:0][PENDING_W-1:0] pending_max
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // The service never reads a row that is being written, so only register reads forward
  a_service_no_hazard :
  assert property (step && file_we |-> file_waddr != pointer)
  else $error("counters: service read meets a write of the same row");

  // The first pass steps every row in turn and writes each one
  a_first_pass_steps :
  assert property (first |-> step)
  else $error("counters: first pass held for a read");

  a_first_pass_writes :
  assert property (s1_first |-> s1_valid)
  else $error("counters: first pass skipped the write of a row");

  // A register read never meets the first pass at the file
  a_read_after_first_pass :
  assert property (rd_file |-> !sweep && !step && file_re)
  else $error("counters: register read at the file during the first pass or beside a step");

  a_pointer_range :
  assert property (pointer < ROW_W'(ROWS))
  else $error("counters: service pointer past the last row");

  // No pending count overflows
  for (genvar row = 0; row < ROWS; row++) begin : g_row
    a_pending_fits :
    assert property (!take[row] |->
        (PENDING_W + 1)'(pending[row]) + (PENDING_W + 1)'(row_add[row]) <=
        (PENDING_W + 1)'(pending_max[row]))
    else $error("counters: pending count of row %0d overflows", row);
  end

  c_read_forward :
  cover property (rd_file && file_we && file_waddr == file_raddr);

  c_read_during_step_hold :
  cover property (rd_file && !sweep);

endmodule

bind swr_host_counters swr_host_counters_chk u_host_counters_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .sweep      (sweep_q),
    .first      (first_q),
    .s1_first   (s1_first_q),
    .s1_valid   (s1_valid_q),
    .step       (step),
    .rd_file    (rd_file),
    .pointer    (pointer_q),
    .file_re    (file_re),
    .file_raddr (file_raddr),
    .file_we    (file_we),
    .file_waddr (file_waddr),
    .take       (take),
    .row_add    (row_add),
    .pending    (pending),
    .pending_max(PENDING_MAX)
);
