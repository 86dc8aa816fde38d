// Host counter file

module swr_host_counters
  import swr_pkg::*;
  import swr_reg_pkg::*;
#(
    parameter bit HAS_AVG = 1'b1,
    parameter bit HAS_RING = 1'b1,
    parameter bit HAS_FLOOR = 1'b1,
    localparam int unsigned INDEX_W = 6
) (
    input logic clk,
    input logic rst_n,

    // Unit events
    input tb_cnt_evt_t     tb_event,
    input ingest_cnt_evt_t ingest_event,
    input mtch_cnt_evt_t   match_event,
    input avg_cnt_evt_t    avg_event,

    // Host events
    input logic   acc_exchange,
    input integ_t acc_integrity,
    input logic   acc_summary,
    input logic   delivered,
    input logic   ring_error_rsp,
    input logic   ring_stray,

    // Register read, answered in the next cycle
    input  logic               rd_start,
    input  logic [INDEX_W-1:0] rd_index,
    output logic [       31:0] rd_value,

    // Drop cause
    input  logic [31:0] drop_thresh,
    output logic        drop_reached
);

  localparam int unsigned FILE_ROWS = 32;
  localparam int unsigned ROWS = 30;
  localparam int unsigned ROW_W = $clog2(FILE_ROWS);
  localparam int unsigned PENDING_WIDE_W = 8;
  localparam int unsigned VALUE_W = 32;
  localparam int unsigned ROW_MATCH_FIRST = CNT_MATCH_DUP;
  localparam int unsigned ROW_MATCH_LAST = CNT_MATCH_PROTOCOL;
  localparam logic [VALUE_W-1:0] MATCH_MAX = 32'h0000_FFFF;

  // Rows of the host's own counters
  localparam int unsigned ROW_HOST_FIRST = CNT_AVG_ORPHANS + 1;
  localparam int unsigned ROW_INTEG_FIRST = ROW_HOST_FIRST + CNT_HOST_STRAY - CNT_HOST_EXCHANGES + 1;

  // Size each pending count for its fastest source over the longest gap between two steps of its
  // row, 45 cycles: results at most one in 16 cycles, timing events one in 2, accepted records
  // one in 6, two events a cycle on the orphan and lost-mark rows, and one a cycle elsewhere
  function automatic int unsigned pending_width(int unsigned row);
    if (row == CNT_MEAS_DONE || row == CNT_MEAS_INVALID) begin
      return 2;
    end else if (row == CNT_FTAB_EVICT || row == CNT_FTAB_CLAIM_LOST) begin
      return 5;
    end else if (row == CNT_FTAB_ORPHAN || row == CNT_INGEST_MARK_LOST) begin
      return 7;
    end else if (row == CNT_AVG_BURSTS || row == ROW_HOST_FIRST || row == ROW_HOST_FIRST + 1 ||
                 row >= ROW_INTEG_FIRST) begin
      return 4;
    end
    return 6;
  endfunction

  function automatic logic [ROWS-1:0][PENDING_WIDE_W-1:0] pending_limits();
    logic [ROWS-1:0][PENDING_WIDE_W-1:0] limits;
    for (int unsigned row = 0; row < ROWS; row++) begin
      limits[row] = PENDING_WIDE_W'((1 << pending_width(row)) - 1);
    end
    return limits;
  endfunction

  // The largest value of each pending count, which the checker holds the counts to
  /* verilator lint_off UNUSEDPARAM */
  localparam logic [ROWS-1:0][PENDING_WIDE_W-1:0] PENDING_MAX = pending_limits();
  /* verilator lint_on UNUSEDPARAM */

  // Map a counter index to its row
  function automatic logic has_row(logic [INDEX_W-1:0] index);
    return index <= INDEX_W'(CNT_AVG_ORPHANS) ||
        (index >= INDEX_W'(CNT_HOST_EXCHANGES) && index <= INDEX_W'(CNT_HOST_STRAY)) ||
        (index >= INDEX_W'(CNT_INTEG_LEAD) && index <= INDEX_W'(CNT_INTEG_RTT_FLOOR));
  endfunction

  function automatic logic [ROW_W-1:0] row_of(logic [INDEX_W-1:0] index);
    logic [ROW_W-1:0] low;
    low = index[ROW_W-1:0];
    if (index >= INDEX_W'(CNT_INTEG_LEAD)) begin
      return low + ROW_W'(ROW_INTEG_FIRST) - ROW_W'(CNT_INTEG_LEAD);
    end else if (index >= INDEX_W'(CNT_HOST_EXCHANGES)) begin
      return low + ROW_W'(ROW_HOST_FIRST) - ROW_W'(CNT_HOST_EXCHANGES);
    end
    return low;
  endfunction

  // Register the host's own events
  logic [CNT_HOST_STRAY-CNT_HOST_EXCHANGES:0] host_event_q;
  integ_t integ_event_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_event_q  <= '0;
      integ_event_q <= '0;
    end else begin
      host_event_q <= {
        ring_stray && HAS_RING,
        ring_error_rsp && HAS_RING,
        delivered,
        acc_summary && HAS_AVG,
        acc_exchange
      };
      integ_event_q <= acc_exchange ? acc_integrity : '0;
      if (!HAS_FLOOR) begin
        integ_event_q.rtt_floor <= 1'b0;
      end
    end
  end

  // Gather the events of each row
  logic [ROWS-1:0][1:0] row_add;

  always_comb begin
    row_add = '0;
    for (int unsigned cause = 0; cause < MEAS_DROP_CAUSES; cause++) begin
      row_add[CNT_DROP_FIRST+cause] = 2'(ingest_event.drop[cause]);
    end
    row_add[CNT_MEAS_DONE] = 2'(tb_event.meas_done);
    row_add[CNT_MEAS_INVALID] = 2'(tb_event.meas_invalid);
    row_add[CNT_FTAB_EVICT] = 2'(tb_event.evict);
    row_add[CNT_FTAB_CLAIM_LOST] = 2'(tb_event.claim_lost);
    row_add[CNT_FTAB_ORPHAN] = 2'(tb_event.orphan_cfo) + 2'(tb_event.orphan_result);
    row_add[CNT_INGEST_MARK_LOST] = 2'(ingest_event.mark_lost[0]) + 2'(ingest_event.mark_lost[1]);
    row_add[CNT_MATCH_DUP] = 2'(match_event.duplicate);
    row_add[CNT_MATCH_STALE] = 2'(match_event.stale);
    row_add[CNT_MATCH_OOO] = 2'(match_event.out_of_order);
    row_add[CNT_MATCH_NO_BURST] = 2'(match_event.no_burst);
    row_add[CNT_MATCH_UNMATCHED] = 2'(match_event.join_unmatched);
    row_add[CNT_MATCH_PROTOCOL] = 2'(match_event.protocol);
    row_add[CNT_AVG_BURSTS] = 2'(avg_event.bursts && HAS_AVG);
    row_add[CNT_AVG_ORPHANS] = 2'(avg_event.orphans && HAS_AVG);
    for (int unsigned index = 0; index <= CNT_HOST_STRAY - CNT_HOST_EXCHANGES; index++) begin
      row_add[ROW_HOST_FIRST+index] = 2'(host_event_q[index]);
    end
    row_add[ROW_INTEG_FIRST]   = 2'(integ_event_q.lead);
    row_add[ROW_INTEG_FIRST+1] = 2'(integ_event_q.spread);
    row_add[ROW_INTEG_FIRST+2] = 2'(integ_event_q.prepath);
    row_add[ROW_INTEG_FIRST+3] = 2'(integ_event_q.rtt_floor);
  end

  // Walk the rows, holding for a register read. The first pass after reset adds each pending
  // count to zero instead of the uncleared row, which clears the file without a sweep of its own.
  logic rd_file;
  logic [ROW_W-1:0] rd_row;
  logic step;
  logic [ROW_W-1:0] pointer_q;
  logic first_q;
  logic s1_first_q;
  logic sweep_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the spare rows take nothing
  logic [FILE_ROWS-1:0] take;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rd_file = rd_start && has_row(rd_index) && !sweep_q;
  assign rd_row = row_of(rd_index);
  assign step = !rd_file;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pointer_q <= '0;
      first_q   <= 1'b1;
    end else if (step) begin
      if (pointer_q == ROW_W'(ROWS - 1)) begin
        pointer_q <= '0;
        first_q   <= 1'b0;
      end else begin
        pointer_q <= pointer_q + 1'b1;
      end
    end
  end

  // Answer reads with zero until the first pass has written its last row, in cycles 0 to 31
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_q <= 1'b1;
    end else begin
      sweep_q <= first_q || s1_first_q;
    end
  end

  always_comb begin
    take = '0;
    take[pointer_q] = step;
  end

  // Pending counts
  // The select spans every row the pointer can name, with the two spare rows at zero, so that
  // no read of the select falls outside it and leaves its value open.
  logic [FILE_ROWS-1:0][PENDING_WIDE_W-1:0] pending;

  assign pending[FILE_ROWS-1:ROWS] = '0;

  for (genvar row = 0; row < ROWS; row++) begin : g_pending
    localparam int unsigned WIDTH = pending_width(row);
    logic [WIDTH-1:0] count_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        count_q <= '0;
      end else begin
        count_q <= (take[row] ? '0 : count_q) + WIDTH'(row_add[row]);
      end
    end

    assign pending[row] = PENDING_WIDE_W'(count_q);
  end

  // Read the row and take its pending count
  logic [PENDING_WIDE_W-1:0] taken;
  logic s1_valid_q;
  logic [ROW_W-1:0] s1_row_q;
  logic [PENDING_WIDE_W-1:0] s1_add_q;

  assign taken = pending[pointer_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_first_q <= 1'b0;
    end else begin
      s1_valid_q <= step && (taken != '0 || first_q);
      s1_first_q <= first_q;
    end
  end

  always_ff @(posedge clk) begin
    s1_row_q <= pointer_q;
    s1_add_q <= taken;
  end

  // Add, saturating on the matcher's rows, and write the sum in the same cycle
  logic [VALUE_W-1:0] file_rdata;
  logic [VALUE_W-1:0] old_value;
  logic [VALUE_W:0] sum;
  logic match_row;
  logic file_we;
  logic [ROW_W-1:0] file_waddr;
  logic [VALUE_W-1:0] file_wdata;
  logic file_re;
  logic [ROW_W-1:0] file_raddr;

  assign old_value = s1_first_q ? '0 : file_rdata;
  assign sum = {1'b0, old_value} + (VALUE_W + 1)'(s1_add_q);
  assign match_row = s1_row_q >= ROW_W'(ROW_MATCH_FIRST) && s1_row_q <= ROW_W'(ROW_MATCH_LAST);

  assign file_we = s1_valid_q;
  assign file_waddr = s1_row_q;
  assign file_wdata = (match_row && sum[VALUE_W:16] != '0) ? MATCH_MAX : sum[VALUE_W-1:0];
  assign file_re = rd_file || step;
  assign file_raddr = rd_file ? rd_row : pointer_q;

  swr_ram_1r1w #(
      .DEPTH(FILE_ROWS),
      .WIDTH(VALUE_W),
      .MACRO(1'b1)
  ) u_file (
      .clk  (clk),
      .re   (file_re),
      .raddr(file_raddr),
      .rdata(file_rdata),
      .we   (file_we),
      .waddr(file_waddr),
      .wdata(file_wdata)
  );

  // Decide the drop cause from the write and register it, so that the comparison behind the
  // adder ends at a flop. The cause is set at the end of the cycle after the write.
  logic drop_row;
  logic below;
  logic at;
  logic drop_q;

  assign drop_row = s1_row_q < ROW_W'(CNT_DROP_FIRST + CNT_DROP_NUM);
  assign below = old_value < drop_thresh;
  assign at = sum[VALUE_W-1:0] >= drop_thresh;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_q <= 1'b0;
    end else begin
      drop_q <= s1_valid_q && drop_row && drop_thresh != '0 &&
          (sum[VALUE_W] ? (below || at) : (below && at));
    end
  end

  assign drop_reached = drop_q;

  // Answer the register read. The file returns unknown data for a row written in the cycle
  // it is read, so that write is forwarded.
  logic rd_hit_q;
  logic rd_forward_q;
  logic [VALUE_W-1:0] rd_forward_data_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_hit_q     <= 1'b0;
      rd_forward_q <= 1'b0;
    end else begin
      rd_hit_q     <= rd_file;
      rd_forward_q <= rd_file && file_we && file_waddr == rd_row;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_file) begin
      rd_forward_data_q <= file_wdata;
    end
  end

  assign rd_value = !rd_hit_q ? '0 : rd_forward_q ? rd_forward_data_q : file_rdata;

endmodule
