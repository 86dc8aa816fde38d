// Matcher slot data port

module swr_matcher_data
  import swr_pkg::*;
  import swr_matcher_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // An open's burst_seq and averaging slot, written in its act cycle ahead of every other write
    input logic seq_hold,
    input logic seq_write,
    input slot_t seq_slot,
    input burst_seq_t seq_value,
    input logic [AVG_W-1:0] seq_avg,

    // Follow-up stamps, from the RX event's issue to stage 2's match
    input  logic  follow_take,
    input  ts_t   follow_ta,
    input  ts_t   follow_tb,
    input  logic  follow_step,
    input  logic  follow_hit,
    input  slot_t follow_slot,
    output logic  follow_busy,

    // Join answers and whether they join their claim
    input logic rsp_valid,
    // Tag, status and flags are read by the caller, and no answer carries cause 4
    /* verilator lint_off UNUSEDSIGNAL */
    input join_rsp_t rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic tx_join,
    input logic rx_join,
    output logic rsp_ready,
    output logic rsp_take,

    // Reads for the records, held off around writes
    output logic data_hold,
    output logic written,
    output slot_t written_slot,
    input logic re,
    input logic [DATA_AW-1:0] raddr,
    output logic [DATA_W-1:0] rdata
);

  // Write masks, registered as a code and widened after the register
  typedef enum logic [2:0] {
    MASK_STAMP  = 3'd0,
    MASK_SEQ    = 3'd1,
    MASK_WORD   = 3'd2,
    MASK_FOLLOW = 3'd3,
    MASK_ANSWER = 3'd4
  } mask_e;

  function automatic logic [DATA_W-1:0] mask_bits(mask_e mask);
    case (mask)
      MASK_SEQ: return {{BURST_SEQ_W{1'b1}}, 1'b0, {AVG_W{1'b1}}, {AVG_LSB{1'b0}}};
      MASK_WORD: return '1;
      MASK_FOLLOW: return DATA_W'({(TS_W - FU_SPLIT) {1'b1}});
      MASK_ANSWER: return DATA_W'({{(CAUSE_W + CHAIN_W + CFO_W) {1'b1}}, {CFO_LSB{1'b0}}});
      default: return DATA_W'({TS_W{1'b1}});
    endcase
  endfunction

  logic [1:0] follow_state;
  slot_t follow_target;
  ts_t follow_ta_q;
  ts_t follow_tb_q;
  logic rsp_hold;
  logic rsp_second;
  logic rx_first;
  logic we;
  logic [DATA_AW-1:0] waddr;
  logic [DATA_W-1:0] wdata;
  mask_e wmask;
  logic we_q;
  logic [DATA_AW-1:0] waddr_q;
  logic [DATA_W-1:0] wdata_q;
  mask_e wmask_q;

  // Hold the follow-up stamps and write them in two cycles after their match
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      follow_busy  <= 1'b0;
      follow_state <= 2'd0;
    end else begin
      if (follow_take) begin
        follow_busy <= 1'b1;
      end else if ((follow_step && !follow_hit) || (follow_state == 2'd2 && !seq_hold)) begin
        follow_busy <= 1'b0;
      end
      if (follow_step && follow_hit) begin
        follow_state <= 2'd1;
      end else if (seq_hold) begin
        follow_state <= follow_state;
      end else if (follow_state == 2'd1) begin
        follow_state <= 2'd2;
      end else begin
        follow_state <= 2'd0;
      end
    end
  end

  // Load the stamps in every cycle while no follow-up is held
  // A follow-up is taken only while none is held, so the taken stamps are the last loaded, and
  // an enable from a register lets synthesis gate the bank.
  always_ff @(posedge clk) begin
    if (!follow_busy) begin
      follow_ta_q <= follow_ta;
      follow_tb_q <= follow_tb;
    end
    if (follow_step && follow_hit) begin
      follow_target <= follow_slot;
    end
  end

  // Hold answers while the follow-up is written, and an RX answer for its second word
  assign rsp_hold  = follow_state != 2'd0 || seq_hold;
  assign rx_first  = rsp_valid && rx_join && !rsp_second && !rsp_hold;
  assign rsp_take  = rsp_valid && !rsp_hold && !rx_first;
  assign rsp_ready = rst_n && !rsp_hold && !rx_first;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_second <= 1'b0;
    end else if (rx_first) begin
      rsp_second <= 1'b1;
    end else if (rsp_take) begin
      rsp_second <= 1'b0;
    end
  end

  // Choose the word to write: follow-up first, then the join answer
  always_comb begin
    we = 1'b0;
    waddr = {rsp.slot, WORD_TX};
    wdata = DATA_W'(rsp.stamp);
    wmask = MASK_STAMP;
    if (seq_hold) begin
      we = seq_write;
      waddr = {seq_slot, WORD_TX};
      wdata = {seq_value, 1'b0, seq_avg, {AVG_LSB{1'b0}}};
      wmask = MASK_SEQ;
    end else if (follow_state == 2'd1) begin
      we = 1'b1;
      waddr = {follow_target, WORD_FU_LOW};
      wdata = {follow_tb_q[FU_SPLIT-1:0], follow_ta_q};
      wmask = MASK_WORD;
    end else if (follow_state == 2'd2) begin
      we = 1'b1;
      waddr = {follow_target, WORD_FU_HIGH};
      wdata = DATA_W'(follow_tb_q[TS_W-1:FU_SPLIT]);
      wmask = MASK_FOLLOW;
    end else if (rsp_take && tx_join) begin
      we = 1'b1;
    end else if (rx_first) begin
      we = 1'b1;
      waddr = {rsp.slot, WORD_RX};
      wdata = {rsp.los_ratio, rsp.snr, rsp.stamp};
      wmask = MASK_WORD;
    end else if (rsp_take && rx_join) begin
      we = 1'b1;
      waddr = {rsp.slot, WORD_FU_HIGH};
      wdata = DATA_W'({rsp.integrity[CAUSE_W-1:0], rsp.chain, rsp.cfo_hz, {CFO_LSB{1'b0}}});
      wmask = MASK_ANSWER;
    end
  end

  // Register the write, because the macro's inputs need most of the cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      we_q <= 1'b0;
    end else begin
      we_q <= we;
    end
  end

  // The address, data and mask are loaded in every cycle and used only with we_q, which keeps
  // the late write decision off their enables
  always_ff @(posedge clk) begin
    waddr_q <= waddr;
    wdata_q <= wdata;
    wmask_q <= wmask;
  end

  assign data_hold = follow_state != 2'd0 || we_q;
  assign written = we_q;
  assign written_slot = waddr_q[DATA_AW-1:2];

  swr_ram_1r1w #(
      .DEPTH(XCHG_SLOTS * DATA_WORDS),
      .WIDTH(DATA_W),
      .MACRO(1'b1)
  ) u_words (
      .clk  (clk),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata),
      .we   (we_q),
      .waddr(waddr_q),
      .wdata(wdata_q),
      .wmask(mask_bits(wmask_q))
  );

endmodule
