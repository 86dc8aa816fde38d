// Matcher open queue

module swr_matcher_opens
  import swr_pkg::*;
  import swr_matcher_pkg::*;
(
    input logic clk,
    input logic rst_n,
    swr_xchg_if.matcher xchg,
    input logic open_pop,
    input logic open_busy,
    output logic head_valid,
    output open_cmd_t open_head,
    output logic open_queued,
    output logic queue_we,
    output logic queue_full
);

  localparam int unsigned OPEN_AW = $clog2(OPEN_DEPTH);

  logic open_push;
  open_cmd_t open_in;
  logic head_free;
  logic head_direct;
  logic queue_re;
  logic queue_loading;
  logic [OPEN_AW-1:0] queue_wptr;
  logic [OPEN_AW-1:0] queue_rptr;
  logic [OPEN_AW:0] queue_count;
  logic [OPEN_W-1:0] queue_rdata;

  // Queue every open
  always_comb begin
    open_in.session = xchg.open_session;
    open_in.gen = xchg.open_gen;
    open_in.role = xchg.open_role;
    open_in.token = xchg.open_token;
    open_in.retry = xchg.open_retry;
    open_in.can_retry = xchg.open_retries_left != '0;
    open_in.burst_seq = xchg.open_burst_seq[OPEN_SEQ_W-1:0];
    open_in.exchanges = xchg.open_exchanges;
    open_in.avg_slot = xchg.open_avg_slot;
  end

  assign open_push = rst_n && xchg.open_valid;
  assign head_free = !head_valid || open_pop;
  assign head_direct = open_push && head_free && !queue_loading && queue_count == '0;
  assign queue_we = open_push && !head_direct;
  assign queue_re = head_free && !queue_loading && queue_count != '0;
  // An open that has entered the pipeline orders everything taken after it
  assign open_queued = (head_valid && !open_busy) || queue_loading || queue_count != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
      queue_loading <= 1'b0;
      queue_wptr <= '0;
      queue_rptr <= '0;
      queue_count <= '0;
    end else begin
      if (queue_loading || head_direct) begin
        head_valid <= 1'b1;
      end else if (open_pop) begin
        head_valid <= 1'b0;
      end
      queue_loading <= queue_re;
      if (queue_we) begin
        queue_wptr <= queue_wptr + 1'b1;
      end
      if (queue_re) begin
        queue_rptr <= queue_rptr + 1'b1;
      end
      queue_count <= queue_count + (OPEN_AW + 1)'(queue_we) - (OPEN_AW + 1)'(queue_re);
    end
  end

  always_ff @(posedge clk) begin
    if (queue_loading) begin
      open_head <= open_cmd_t'(queue_rdata);
    end else if (head_direct) begin
      open_head <= open_in;
    end
  end

  swr_ram_1r1w #(
      .DEPTH(OPEN_DEPTH),
      .WIDTH(OPEN_W),
      .MACRO(1'b1)
  ) u_open_queue (
      .clk  (clk),
      .re   (queue_re),
      .raddr(queue_rptr),
      .rdata(queue_rdata),
      .we   (queue_we),
      .waddr(queue_wptr),
      .wdata(open_in)
  );

  assign queue_full = queue_count == (OPEN_AW + 1)'(OPEN_DEPTH);

endmodule
