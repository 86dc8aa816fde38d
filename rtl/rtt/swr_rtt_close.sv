// Burst close: sort, trim, mean, minimum and variance

module swr_rtt_close
  import swr_pkg::*;
#(
    parameter int unsigned MULT_AW = 56,
    parameter int unsigned MULT_BW = 48,
    parameter int unsigned DIV_AW = 48,
    parameter int unsigned DIV_BW = 32,
    parameter int unsigned RTT_W = 24,
    localparam int unsigned SLOT_IDX_W = $clog2(AVG_SLOTS),
    localparam int unsigned INDEX_W = $clog2(AVG_DEPTH),
    localparam int unsigned COUNT_W = 6
) (
    input logic clk,
    input logic rst_n,

    input logic [7:0] trim_frac,

    // Burst handed over by the slot table
    input logic                      start,
    input logic     [SLOT_IDX_W-1:0] start_slot,
    input logic                      start_aborted,
    input session_t                  start_session,
    input logic     [          15:0] start_burst_seq,
    input logic     [   COUNT_W-1:0] start_exchanges,
    input logic     [   COUNT_W-1:0] start_dropped,
    input logic     [   COUNT_W-1:0] start_stored,

    output logic                  busy,
    output logic [SLOT_IDX_W-1:0] slot,
    output logic                  done,

    // Slot RAM reads, granted when no RTT is written
    output logic                      rd_req,
    output logic        [INDEX_W-1:0] rd_index,
    input  logic                      rd_grant,
    input  logic signed [  RTT_W-1:0] rd_data,

    swr_arith_if.client mult,
    swr_arith_if.client div,
    swr_vr_if.src       summary
);

  // Name the accumulator widths
  localparam int unsigned SUM_W = RTT_W + INDEX_W + 1;
  localparam int unsigned DEV_SUM_W = RTT_W + INDEX_W;
  localparam int unsigned SQ_SUM_W = 2 * RTT_W + INDEX_W + 1;
  localparam int unsigned WIDE_W = 60;
  localparam int unsigned VAR_W = 48;
  localparam int unsigned MEAN_W = 40;
  localparam int unsigned MEAN_FRAC_W = 8;

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_LOAD,
    ST_TRIM,
    ST_CHECK,
    ST_SKIP,
    ST_FIRST,
    ST_TAKE,
    ST_SQ_REQ,
    ST_SQ_WAIT,
    ST_NQ_PREP,
    ST_NQ_REQ,
    ST_NQ_WAIT,
    ST_SS_REQ,
    ST_SS_WAIT,
    ST_SPREAD,
    ST_VAR_PREP,
    ST_VAR_REQ,
    ST_VAR_WAIT,
    ST_MEAN_PREP,
    ST_MEAN_REQ,
    ST_MEAN_WAIT,
    ST_EMIT
  } state_e;

  state_e state;
  summary_status_e status;
  session_t session;
  logic [15:0] burst_seq;
  logic [COUNT_W-1:0] exchanges;
  logic [COUNT_W-1:0] dropped;
  logic [COUNT_W-1:0] stored;
  logic [COUNT_W-1:0] used;
  logic [COUNT_W-1:0] trim;
  logic [COUNT_W-1:0] issued;
  logic [COUNT_W-1:0] inserted;
  logic [COUNT_W-1:0] skip;
  logic [COUNT_W-1:0] taken;
  logic fetch_pending;

  logic signed [RTT_W-1:0] minimum;
  logic signed [SUM_W-1:0] sum;
  logic [DEV_SUM_W-1:0] dev_sum;
  logic [SQ_SUM_W-1:0] sq_sum;
  logic [WIDE_W-1:0] spread;
  logic [WIDE_W-1:0] sum_squared;
  logic [2*COUNT_W-1:0] used_squared;
  logic too_wide;
  logic [VAR_W-1:0] variance;
  logic signed [MEAN_W-1:0] mean;

  // Hold the operands while a request waits
  logic [MULT_AW-1:0] mult_a;
  logic [MULT_BW-1:0] mult_b;
  logic [DIV_AW-1:0] div_a;
  logic [DIV_BW-1:0] div_b;
  logic div_signed;

  // Sort the burst
  logic sort_clear;
  logic sort_insert;
  logic sort_pop;
  logic signed [RTT_W-1:0] head;

  swr_rtt_sorter #(
      .DEPTH(AVG_DEPTH),
      .WIDTH(RTT_W)
  ) u_sorter (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (sort_clear),
      .insert(sort_insert),
      .value (rd_data),
      .pop   (sort_pop),
      .head  (head)
  );

  // Derive the trim count and the values left from n x trim_frac / 256
  /* verilator lint_off UNUSEDSIGNAL */  // the low byte is the fraction that the floor drops
  logic [COUNT_W+7:0] trim_product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [COUNT_W+1:0] left;
  /* verilator lint_off UNUSEDSIGNAL */  // the top bit is 0 because the values come out sorted
  logic [RTT_W:0] head_offset;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [DIV_AW-1:0] scaled_sum;

  assign trim_product = stored * trim_frac;
  assign left = $signed({2'b00, stored}) - $signed({1'b0, trim, 1'b0});
  assign head_offset = (RTT_W + 1)'(head) - (RTT_W + 1)'(minimum);
  assign scaled_sum = DIV_AW'(sum) <<< MEAN_FRAC_W;

  assign busy = (state != ST_IDLE);
  assign rd_req = (state == ST_LOAD) && (issued != stored);
  assign rd_index = issued[INDEX_W-1:0];
  assign sort_clear = (state == ST_IDLE) && start;
  assign sort_insert = fetch_pending;
  assign sort_pop = (state == ST_SKIP && skip != '0) || (state == ST_TAKE);

  // Step through the close
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      fetch_pending <= 1'b0;
    end else begin
      fetch_pending <= rd_req && rd_grant;
      case (state)
        ST_IDLE: begin
          if (start) begin
            state <= start_aborted ? ST_EMIT : ST_LOAD;
          end
        end
        ST_LOAD: begin
          if (inserted == stored) begin
            state <= ST_TRIM;
          end
        end
        ST_TRIM: begin
          state <= ST_CHECK;
        end
        ST_CHECK: begin
          state <= (left < 2) ? ST_EMIT : ST_SKIP;
        end
        ST_SKIP: begin
          if (skip == '0) begin
            state <= ST_FIRST;
          end
        end
        ST_FIRST: begin
          state <= ST_TAKE;
        end
        ST_TAKE: begin
          state <= ST_SQ_REQ;
        end
        ST_SQ_REQ: begin
          if (mult.req_ready) begin
            state <= ST_SQ_WAIT;
          end
        end
        ST_SQ_WAIT: begin
          if (mult.rsp_valid) begin
            state <= (taken == used) ? ST_NQ_PREP : ST_TAKE;
          end
        end
        ST_NQ_PREP: begin
          state <= ST_NQ_REQ;
        end
        ST_NQ_REQ: begin
          if (mult.req_ready) begin
            state <= ST_NQ_WAIT;
          end
        end
        ST_NQ_WAIT: begin
          if (mult.rsp_valid) begin
            state <= ST_SS_REQ;
          end
        end
        ST_SS_REQ: begin
          if (mult.req_ready) begin
            state <= ST_SS_WAIT;
          end
        end
        ST_SS_WAIT: begin
          if (mult.rsp_valid) begin
            state <= ST_SPREAD;
          end
        end
        ST_SPREAD: begin
          state <= ST_VAR_PREP;
        end
        ST_VAR_PREP: begin
          state <= ST_VAR_REQ;
        end
        ST_VAR_REQ: begin
          if (too_wide) begin
            state <= ST_MEAN_PREP;
          end else if (div.req_ready) begin
            state <= ST_VAR_WAIT;
          end
        end
        ST_VAR_WAIT: begin
          if (div.rsp_valid) begin
            state <= ST_MEAN_PREP;
          end
        end
        ST_MEAN_PREP: begin
          state <= ST_MEAN_REQ;
        end
        ST_MEAN_REQ: begin
          if (div.req_ready) begin
            state <= ST_MEAN_WAIT;
          end
        end
        ST_MEAN_WAIT: begin
          if (div.rsp_valid) begin
            state <= ST_EMIT;
          end
        end
        default: begin
          if (summary.ready) begin
            state <= ST_IDLE;
          end
        end
      endcase
    end
  end

  // Accumulate and divide
  always_ff @(posedge clk) begin
    case (state)
      ST_IDLE: begin
        if (start) begin
          slot <= start_slot;
          session <= start_session;
          burst_seq <= start_burst_seq;
          exchanges <= start_exchanges;
          dropped <= start_dropped;
          stored <= start_stored;
          issued <= '0;
          inserted <= '0;
          used <= '0;
          status <= start_aborted ? SST_ABORTED : SST_INVALID;
          mean <= '0;
          minimum <= '0;
          variance <= '0;
        end
      end
      ST_LOAD: begin
        if (rd_req && rd_grant) begin
          issued <= issued + 1'b1;
        end
        if (fetch_pending) begin
          inserted <= inserted + 1'b1;
        end
      end
      ST_TRIM: begin
        trim <= trim_product[COUNT_W+7:8];
      end
      ST_CHECK: begin
        used <= (left < 0) ? '0 : COUNT_W'(left);
        skip <= trim;
      end
      ST_SKIP: begin
        if (skip != '0) begin
          skip <= skip - 1'b1;
        end
      end
      ST_FIRST: begin
        minimum <= head;
        sum <= '0;
        dev_sum <= '0;
        sq_sum <= '0;
        taken <= '0;
        used_squared <= used * used;
      end

      // Square the deviation from the minimum
      ST_TAKE: begin
        sum <= sum + SUM_W'(head);
        dev_sum <= dev_sum + DEV_SUM_W'(head_offset[RTT_W-1:0]);
        mult_a <= MULT_AW'(head_offset[RTT_W-1:0]);
        mult_b <= MULT_BW'(head_offset[RTT_W-1:0]);
        taken <= taken + 1'b1;
      end
      ST_SQ_WAIT: begin
        if (mult.rsp_valid) begin
          sq_sum <= sq_sum + SQ_SUM_W'(mult.r0);
        end
      end

      // Form m x sum of squares, then the squared sum
      ST_NQ_PREP: begin
        mult_a <= MULT_AW'(sq_sum);
        mult_b <= MULT_BW'(used);
      end
      ST_NQ_WAIT: begin
        if (mult.rsp_valid) begin
          spread <= WIDE_W'({mult.r1, mult.r0});
          mult_a <= MULT_AW'(dev_sum);
          mult_b <= MULT_BW'(dev_sum);
        end
      end
      ST_SS_WAIT: begin
        if (mult.rsp_valid) begin
          sum_squared <= WIDE_W'({mult.r1, mult.r0});
        end
      end

      // Divide the spread by m^2 unless it saturates
      ST_SPREAD: begin
        spread <= spread - sum_squared;
      end
      ST_VAR_PREP: begin
        div_a <= spread[DIV_AW-1:0];
        div_b <= DIV_BW'(used_squared);
        div_signed <= 1'b0;
        too_wide <= (spread[WIDE_W-1:VAR_W] != '0);
      end
      ST_VAR_REQ: begin
        if (too_wide) begin
          variance <= '1;
        end
      end
      ST_VAR_WAIT: begin
        if (div.rsp_valid) begin
          variance <= VAR_W'(div.r0);
        end
      end

      // Round the mean half away from zero by biasing the dividend
      ST_MEAN_PREP: begin
        if (sum < 0) begin
          div_a <= scaled_sum - DIV_AW'(used[COUNT_W-1:1]);
        end else begin
          div_a <= scaled_sum + DIV_AW'(used[COUNT_W-1:1]);
        end
        div_b <= DIV_BW'(used);
        div_signed <= 1'b1;
      end
      ST_MEAN_WAIT: begin
        if (div.rsp_valid) begin
          mean   <= div.r0[MEAN_W-1:0];
          status <= SST_VALID;
        end
      end
      default: begin
      end
    endcase
  end

  // Request the shared units
  assign mult.req_valid = (state == ST_SQ_REQ) || (state == ST_NQ_REQ) || (state == ST_SS_REQ);
  assign mult.req_signed = 1'b0;
  assign mult.a = mult_a;
  assign mult.b = mult_b;

  assign div.req_valid = (state == ST_VAR_REQ && !too_wide) || (state == ST_MEAN_REQ);
  assign div.req_signed = div_signed;
  assign div.a = div_a;
  assign div.b = div_b;

  // Build the summary record
  summary_rec_t record;

  always_comb begin
    record = '0;
    record.rtype = REC_SUMMARY;
    record.status = status;
    record.session = session;
    record.n_exchanges = exchanges;
    record.n_dropped = dropped;
    record.n_stored = stored;
    record.n_used = (status == SST_ABORTED) ? '0 : used;
    record.rtt_mean = (status == SST_VALID) ? mean : '0;
    record.rtt_min = (status == SST_VALID) ? 32'(minimum) : '0;
    record.variance = (status == SST_VALID) ? variance : '0;
    record.burst_seq = burst_seq;
  end

  assign summary.valid = rst_n && (state == ST_EMIT);
  assign summary.data = record;
  assign done = summary.valid && summary.ready;

endmodule
