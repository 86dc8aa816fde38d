// Burst close: trim, mean, minimum and variance of the sorted values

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

    input  logic                  start,
    input  logic [SLOT_IDX_W-1:0] start_slot,
    input  logic                  start_aborted,
    output logic                  busy,
    output logic [SLOT_IDX_W-1:0] slot,
    output logic                  done,

    // Fields of the slot being closed, steady while it closes
    input session_t               session,
    input logic     [       15:0] burst_seq,
    input logic     [COUNT_W-1:0] stored,
    input logic     [COUNT_W-1:0] dropped,
    input logic     [COUNT_W-1:0] flagged,
    input logic     [        2:0] causes,

    // Slot RAM reads, granted while no insertion runs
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
  localparam int unsigned ACC_W = 2 * DEV_SUM_W;
  localparam int unsigned LOW_W = ACC_W / 2;
  localparam int unsigned HIGH_W = ACC_W - LOW_W;
  localparam int unsigned VAR_W = 48;
  localparam int unsigned MEAN_W = 40;
  localparam int unsigned MEAN_FRAC_W = 8;
  localparam int unsigned TRIM_W = INDEX_W;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_TRIM,
    ST_CHECK,
    ST_READ,
    ST_FETCH,
    ST_MULT_REQ,
    ST_MULT_LOW,
    ST_MULT_HIGH,
    ST_VAR_CHECK,
    ST_VAR_REQ,
    ST_MEAN_PREP,
    ST_VAR_WAIT,
    ST_MEAN_REQ,
    ST_MEAN_WAIT,
    ST_EMIT
  } state_e;

  // Products on the multiplier, in this order
  typedef enum logic [1:0] {
    OP_SQUARE,
    OP_SCALE,
    OP_SUM_SQUARE
  } op_e;

  state_e state;
  op_e op;
  logic [TRIM_W-1:0] trim;
  logic [COUNT_W-1:0] used;
  logic [INDEX_W-1:0] index;
  logic valid;
  logic aborted;
  logic saturated_q;
  logic carry;

  logic signed [RTT_W-1:0] minimum;
  logic [RTT_W-1:0] deviation;
  logic signed [SUM_W-1:0] sum;
  logic [DEV_SUM_W-1:0] dev_sum;
  logic [ACC_W-1:0] acc;

  // Derive the trim and the values left from n x trim_frac / 256
  /* verilator lint_off UNUSEDSIGNAL */  // the low byte is the fraction that the floor drops
  logic [COUNT_W+7:0] trim_product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [COUNT_W+1:0] left;
  logic [INDEX_W-1:0] last_index;
  logic first;
  logic saturated;
  logic [2*COUNT_W-1:0] used_squared;

  assign trim_product = stored * trim_frac;
  assign left = $signed({2'b00, stored}) - $signed({1'b0, trim, 1'b0});
  assign last_index = INDEX_W'(stored - 1'b1) - trim;
  assign first = (index == trim);
  assign saturated = (acc[ACC_W-1:VAR_W] != '0);
  assign used_squared = used * used;

  // Add or subtract each product in two halves, with the carry or borrow between them
  /* verilator lint_off UNUSEDSIGNAL */  // the products used are under 2^58
  logic [2*MULT_AW-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ACC_W-1:0] operand;
  logic subtract;
  logic [LOW_W:0] low_sum;
  logic [HIGH_W-1:0] high_sum;

  assign product = {mult.r1, mult.r0};
  assign operand = product[ACC_W-1:0];
  assign subtract = (op == OP_SUM_SQUARE);
  assign low_sum = subtract ? {1'b0, acc[LOW_W-1:0]} - {1'b0, operand[LOW_W-1:0]} :
      {1'b0, acc[LOW_W-1:0]} + {1'b0, operand[LOW_W-1:0]};
  assign high_sum = subtract ?
      acc[ACC_W-1:LOW_W] - operand[ACC_W-1:LOW_W] - HIGH_W'(carry) :
      acc[ACC_W-1:LOW_W] + operand[ACC_W-1:LOW_W] + HIGH_W'(carry);

  // Bias the sum by m/2 away from zero for the rounded mean
  logic signed [SUM_W+MEAN_FRAC_W-1:0] scaled_sum;
  logic signed [SUM_W+MEAN_FRAC_W-1:0] half_used;

  assign scaled_sum = {sum, MEAN_FRAC_W'(0)};
  assign half_used = (SUM_W + MEAN_FRAC_W)'(used[COUNT_W-1:1]);

  assign busy = (state != ST_IDLE);
  assign rd_req = (state == ST_READ);
  assign rd_index = index;

  // Step through the close
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
    end else begin
      case (state)
        ST_IDLE: begin
          if (start) begin
            state <= ST_TRIM;
          end
        end
        ST_TRIM: begin
          state <= aborted ? ST_EMIT : ST_CHECK;
        end
        ST_CHECK: begin
          state <= (left < 2) ? ST_EMIT : ST_READ;
        end
        ST_READ: begin
          if (rd_grant) begin
            state <= ST_FETCH;
          end
        end
        ST_FETCH: begin
          state <= first ? ST_READ : ST_MULT_REQ;
        end
        ST_MULT_REQ: begin
          if (mult.req_ready) begin
            state <= ST_MULT_LOW;
          end
        end
        ST_MULT_LOW: begin
          if (mult.rsp_valid) begin
            state <= ST_MULT_HIGH;
          end
        end
        ST_MULT_HIGH: begin
          if (op == OP_SUM_SQUARE) begin
            state <= ST_VAR_CHECK;
          end else if (op == OP_SQUARE && index != last_index) begin
            state <= ST_READ;
          end else begin
            state <= ST_MULT_REQ;
          end
        end
        ST_VAR_CHECK: begin
          state <= ST_VAR_REQ;
        end
        ST_VAR_REQ: begin
          if (saturated_q || div.req_ready) begin
            state <= ST_MEAN_PREP;
          end
        end
        ST_MEAN_PREP: begin
          state <= ST_VAR_WAIT;
        end
        ST_VAR_WAIT: begin
          if (saturated_q || div.rsp_valid) begin
            state <= ST_MEAN_REQ;
          end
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
      // Clear the statistics, which an invalid or aborted summary reports as 0
      ST_IDLE: begin
        if (start) begin
          slot <= start_slot;
          aborted <= start_aborted;
          valid <= 1'b0;
          used <= '0;
          minimum <= '0;
          sum <= '0;
          dev_sum <= '0;
          acc <= '0;
        end
      end
      ST_TRIM: begin
        trim <= trim_product[TRIM_W+7:8];
      end
      ST_CHECK: begin
        used  <= (left < 0) ? '0 : COUNT_W'(left);
        index <= trim;
      end

      // Keep the first value as the minimum, square the deviation of the others
      ST_FETCH: begin
        sum <= sum + SUM_W'(rd_data);
        if (first) begin
          minimum <= rd_data;
          op <= OP_SQUARE;
          index <= index + 1'b1;
        end else begin
          deviation <= RTT_W'(rd_data - minimum);
        end
      end
      ST_MULT_REQ: begin
        if (mult.req_ready) begin
          if (op == OP_SQUARE) begin
            dev_sum <= dev_sum + DEV_SUM_W'(deviation);
          end
          if (op == OP_SCALE) begin
            acc <= '0;
          end
        end
      end
      ST_MULT_LOW: begin
        if (mult.rsp_valid) begin
          {carry, acc[LOW_W-1:0]} <= low_sum;
        end
      end
      ST_MULT_HIGH: begin
        acc[ACC_W-1:LOW_W] <= high_sum;
        if (op == OP_SQUARE && index != last_index) begin
          index <= index + 1'b1;
        end else if (op == OP_SQUARE) begin
          op <= OP_SCALE;
        end else begin
          op <= OP_SUM_SQUARE;
        end
      end

      // Divide m x sum of squares minus the squared sum by m^2 unless it saturates
      ST_VAR_CHECK: begin
        saturated_q <= saturated;
      end
      ST_MEAN_PREP: begin
        if (sum < 0) begin
          acc <= ACC_W'(scaled_sum - half_used);
        end else begin
          acc <= ACC_W'(scaled_sum + half_used);
        end
      end

      // Keep the variance in the sum registers, which are free once the dividend is formed
      ST_VAR_WAIT: begin
        if (saturated_q) begin
          {dev_sum, sum} <= (DEV_SUM_W + SUM_W)'({VAR_W{1'b1}});
        end else if (div.rsp_valid) begin
          {dev_sum, sum} <= (DEV_SUM_W + SUM_W)'(div.r0[VAR_W-1:0]);
        end
      end
      ST_MEAN_WAIT: begin
        if (div.rsp_valid) begin
          acc   <= ACC_W'(div.r0);
          valid <= 1'b1;
        end
      end
      default: begin
      end
    endcase
  end

  // Request the multiplier, a square or m x sum of squares
  logic [DEV_SUM_W-1:0] root;

  assign root = (op == OP_SUM_SQUARE) ? dev_sum : DEV_SUM_W'(deviation);

  always_comb begin
    mult.req_valid = (state == ST_MULT_REQ);
    mult.a = MULT_AW'(root);
    mult.b = MULT_BW'(root);
    if (op == OP_SCALE) begin
      mult.a = MULT_AW'(acc);
      mult.b = MULT_BW'(used);
    end
  end
  assign mult.req_signed = 1'b0;

  // Request the divider, the variance unsigned and the mean signed
  logic mean_request;

  assign mean_request = (state == ST_MEAN_REQ);
  assign div.req_valid = (state == ST_VAR_REQ && !saturated_q) || mean_request;
  assign div.req_signed = mean_request;
  assign div.a = acc[DIV_AW-1:0];
  assign div.b = mean_request ? DIV_BW'(used) : DIV_BW'(used_squared);

  // Build the summary record
  summary_rec_t record;
  logic [COUNT_W:0] exchanges;
  logic [VAR_W-1:0] variance;

  assign exchanges = {1'b0, stored} + {1'b0, dropped};
  assign variance  = VAR_W'({dev_sum, sum});

  always_comb begin
    record = '0;
    record.rtype = REC_SUMMARY;
    record.status = aborted ? SST_ABORTED : (valid ? SST_VALID : SST_INVALID);
    record.session = session;
    record.n_exchanges = exchanges[COUNT_W] ? '1 : exchanges[COUNT_W-1:0];
    record.n_dropped = dropped;
    record.n_stored = stored;
    record.n_used = aborted ? '0 : used;
    record.rtt_mean = acc[MEAN_W-1:0];
    record.rtt_min = 32'(minimum);
    record.variance = variance;
    record.burst_seq = burst_seq;
    record.integrity = {flagged != '0, causes};
    record.n_flagged = flagged;
  end

  assign summary.valid = rst_n && (state == ST_EMIT);
  assign summary.data = record;
  assign done = summary.valid && summary.ready;

endmodule
