// Result FIFO read over the register port

module swr_host_fifo
  import swr_pkg::*;
#(
    parameter int unsigned RECORDS = 32,
    localparam int unsigned WORDS_PER_RECORD = REC_W / 32,
    localparam int unsigned WORD_IDX_W = $clog2(WORDS_PER_RECORD),
    localparam int unsigned HELD_W = $clog2(RECORDS + 1)
) (
    input logic clk,
    input logic rst_n,

    // Records in
    input  logic              push,
    input  logic [ REC_W-1:0] push_data,
    output logic              push_ready,
    output logic [HELD_W-1:0] held,
    output logic              delivered,

    // Word reads
    input  logic                  pop,
    output logic [    HELD_W-1:0] records,
    output logic [WORD_IDX_W-1:0] word_index,
    output logic                  out_valid,
    output logic [          31:0] out_data
);

  localparam int unsigned WORDS = RECORDS * WORDS_PER_RECORD;
  localparam int unsigned LEVEL_W = $clog2(WORDS + 8);

  logic stage_valid_q;
  logic [REC_W-1:0] stage_data_q;
  logic [WORD_IDX_W-1:0] stage_word_q;
  logic [HELD_W-1:0] held_q;
  logic [HELD_W-1:0] records_q;
  logic [WORD_IDX_W-1:0] read_word_q;
  logic fifo_in_ready;
  logic word_push;
  logic last_push;
  logic last_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LEVEL_W-1:0] fifo_level;  // whole records are counted here instead
  /* verilator lint_on UNUSEDSIGNAL */

  assign push_ready = rst_n && !stage_valid_q && held_q != HELD_W'(RECORDS);
  assign word_push = stage_valid_q && fifo_in_ready;
  assign last_push = word_push && stage_word_q == '1;
  assign last_pop = pop && read_word_q == '1;
  assign delivered = last_push;
  assign held = held_q;
  assign records = records_q;
  assign word_index = read_word_q;

  swr_fifo_ram #(
      .WIDTH(32),
      .DEPTH(WORDS)
  ) u_words (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (stage_valid_q),
      .in_ready (fifo_in_ready),
      .in_data  (stage_data_q[31:0]),
      .out_valid(out_valid),
      .out_ready(pop),
      .out_data (out_data),
      .level    (fifo_level)
  );

  // Stage one record and feed it out word by word
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
      stage_word_q  <= '0;
    end else if (push) begin
      stage_valid_q <= 1'b1;
      stage_word_q  <= '0;
    end else if (word_push) begin
      stage_word_q <= stage_word_q + 1'b1;
      if (last_push) begin
        stage_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      stage_data_q <= push_data;
    end else if (word_push) begin
      stage_data_q <= stage_data_q >> 32;
    end
  end

  // Count held, whole and partly read records
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q      <= '0;
      records_q   <= '0;
      read_word_q <= '0;
    end else begin
      held_q <= held_q + HELD_W'(push) - HELD_W'(last_pop);
      records_q <= records_q + HELD_W'(last_push) - HELD_W'(last_pop);
      if (pop) begin
        read_word_q <= read_word_q + 1'b1;
      end
    end
  end

endmodule
