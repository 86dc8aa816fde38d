// Arrival time assembly

module swr_timebase_toa
  import swr_pkg::*;
  import swr_cfg_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
          swr_tbl_rd_if.client cal_rd,

    input  logic         in_valid,
    output logic         in_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // the spacing is not kept in the frame table
    input  meas_result_t in_result,
    /* verilator lint_on UNUSEDSIGNAL */

    output tag_t held_tag,
    input  logic entry_match,
    input  bw_e  entry_bw,

    output logic                       read_req,
    output logic                       read_time,
    output logic                       read_hold,
    input  logic                       read_grant,
    input  logic                       read_lost,
    input  ts_t                        read_stamp,
    input  logic signed [COARSE_W-1:0] read_coarse,
    input  epoch_t                     read_epoch,

    output logic                  write_req,
    output logic                  write_quality,
    input  logic                  write_grant,
    output ts_t                   write_toa,
    output epoch_t                write_epoch,
    output chain_t                write_chain,
    output fp_flags_t             write_flags,
    output logic      [        2:0] write_causes,
    output logic      [SNR_W-1:0] write_snr,
    output logic      [LOS_W-1:0] write_los,

    output logic done,
    output logic done_valid,
    output logic done_written
);

  localparam int unsigned POS_W = COARSE_W + FP_FRAC_W + 1;
  localparam int unsigned PROD_W = POS_W + 13;
  localparam int unsigned DELAY_W = PROD_W - 4;
  localparam int unsigned LOW_W = TS_W / 2;
  localparam int unsigned HIGH_W = TS_W - LOW_W;
  localparam int unsigned CAL_HIGH_W = DELAY_W - LOW_W;

  typedef enum logic [4:0] {
    T_IDLE,
    T_EPOCH_READ,
    T_EPOCH,
    T_TIME_READ,
    T_TIME,
    T_MUL1,
    T_MUL2,
    T_MUL3,
    T_MUL4,
    T_MUL5,
    T_ROUND,
    T_SHIFT,
    T_CAL,
    T_FINAL_READ,
    T_SUM_LOW,
    T_HIGH_READ,
    T_SUM_HIGH,
    T_WRITE_TOA,
    T_WRITE_QUALITY
  } state_e;

  // Result fields held while the arrival time is formed
  typedef struct packed {
    tag_t tag;
    logic valid;
    chain_t chain;
    logic [SNR_W-1:0] snr;
    logic [LOS_W-1:0] los_ratio;
    fp_flags_t flags;
    logic [2:0] causes;
  } held_t;

  state_e state;
  held_t held;
  epoch_t epoch;
  bw_e bw;
  ts_t acc;
  logic sum_carry;

  logic busy;
  assign busy = (state != T_IDLE);
  assign in_ready = rst_n && !busy;
  assign held_tag = held.tag;

  // Request the port for the step at hand
  assign read_req = (state == T_EPOCH_READ) || (state == T_EPOCH) || (state == T_TIME_READ) ||
      (state == T_CAL) || (state == T_FINAL_READ) || (state == T_HIGH_READ);
  assign read_time = (state != T_EPOCH_READ);
  assign read_hold = (state == T_SUM_LOW);
  assign write_req = entry_match && ((state == T_WRITE_TOA) || (state == T_WRITE_QUALITY));
  assign write_quality = (state == T_WRITE_QUALITY);

  // End on the last write, or early when the entry no longer waits for the result
  logic ending;
  assign ending = ((state == T_WRITE_QUALITY) && (!entry_match || write_grant)) ||
      ((state == T_WRITE_TOA) && !entry_match);
  assign done = ending;
  assign done_valid = held.valid;
  assign done_written = (state == T_WRITE_QUALITY) && entry_match && write_grant;

  // Step through one result
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= T_IDLE;
    end else begin
      unique case (state)
        T_IDLE: begin
          if (in_valid) begin
            state <= T_EPOCH_READ;
          end
        end
        T_EPOCH_READ: begin
          if (read_grant) begin
            state <= T_EPOCH;
          end
        end
        T_EPOCH: state <= read_grant ? T_TIME : T_TIME_READ;
        T_TIME_READ: begin
          if (read_grant) begin
            state <= T_TIME;
          end
        end
        T_TIME: state <= T_MUL1;
        T_MUL1: state <= T_MUL2;
        T_MUL2: state <= T_MUL3;
        T_MUL3: state <= T_MUL4;
        T_MUL4: state <= T_MUL5;
        T_MUL5: state <= T_ROUND;
        T_ROUND: state <= T_SHIFT;
        T_SHIFT: state <= T_CAL;
        T_CAL: state <= read_grant ? T_SUM_LOW : T_FINAL_READ;
        T_FINAL_READ: begin
          if (read_grant) begin
            state <= T_SUM_LOW;
          end
        end
        // A TX event's calibration read can take the port while the time word should hold,
        // so the word is read again for the high half
        T_SUM_LOW: state <= read_lost ? T_HIGH_READ : T_SUM_HIGH;
        T_HIGH_READ: begin
          if (read_grant) begin
            state <= T_SUM_HIGH;
          end
        end
        T_SUM_HIGH: state <= T_WRITE_TOA;
        T_WRITE_TOA: begin
          if (!entry_match) begin
            state <= T_IDLE;
          end else if (write_grant) begin
            state <= T_WRITE_QUALITY;
          end
        end
        T_WRITE_QUALITY: begin
          if (ending) begin
            state <= T_IDLE;
          end
        end
        default: state <= T_IDLE;
      endcase
    end
  end

  // Read the RX calibration of the result's chain and the event's bandwidth once the event is
  // known. The word arrives long before the subtraction in T_CAL needs it.
  logic cal_pending;
  logic signed [CAL_W-1:0] rx_latency;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cal_pending <= 1'b0;
    end else if (state == T_EPOCH) begin
      cal_pending <= 1'b1;
    end else if (cal_rd.gnt) begin
      cal_pending <= 1'b0;
    end
  end

  assign cal_rd.req   = cal_pending;
  assign cal_rd.index = TBL_AW'(TBL_RX_CAL_BASE) + TBL_AW'({held.chain, bw});

  always_ff @(posedge clk) begin
    if (cal_rd.rvalid) begin
      rx_latency <= cal_rd.rdata[CAL_W-1:0];
    end
  end

  // Form D = round(x x 3125 / 2^(6+bw)) as x times 5 five times, then rounded as
  // floor((floor(y / 2^(5+bw)) + 1) / 2), which is the same, less the calibration
  logic [3:0] shift;
  logic signed [PROD_W-1:0] product;
  logic signed [PROD_W-1:0] scaled;
  assign shift   = 4'd6 + 4'(bw);
  assign product = acc[PROD_W-1:0];
  assign scaled  = product >>> (shift - 4'd1);

  // Share one adder between the position, the multiplies, the rounding, the calibration's low
  // half and the time word's low half. The low halves leave the upper operand bits at zero, so
  // their carry out is the sum's bit LOW_W.
  logic low_step;
  logic [PROD_W-1:0] add_a;
  logic [PROD_W-1:0] add_b;
  logic add_carry;
  logic [PROD_W-1:0] add_sum;
  logic signed [LOW_W-1:0] rx_latency_low;
  assign low_step = (state == T_CAL) || (state == T_SUM_LOW);
  assign add_a = low_step ? PROD_W'(acc[LOW_W-1:0]) : product;
  assign rx_latency_low = LOW_W'(rx_latency);

  always_comb begin
    add_b = '0;
    add_carry = 1'b0;
    unique case (state)
      T_TIME: add_b = PROD_W'(read_coarse) <<< FP_FRAC_W;
      T_MUL1, T_MUL2, T_MUL3, T_MUL4, T_MUL5: add_b = product <<< 2;
      T_SHIFT: add_carry = 1'b1;
      T_CAL: begin
        add_b = {(PROD_W - LOW_W)'(0), ~rx_latency_low};
        add_carry = 1'b1;
      end
      T_SUM_LOW: add_b = PROD_W'(read_stamp[LOW_W-1:0]);
      default: ;
    endcase
  end

  swr_timebase_csadd #(
      .WIDTH(PROD_W),
      .SPLIT(PROD_W / 2)
  ) u_adder (
      .a    (add_a),
      .b    (add_b),
      .carry(add_carry),
      .sum  (add_sum)
  );

  // Subtract the calibration from the 36 bits of D in two halves. The high half is formed in
  // the cycle of the time word's low add from the kept borrow and sign, so the table is still
  // read only in the last cycle of the nine.
  logic [CAL_HIGH_W-1:0] cal_high;
  logic cal_borrow;
  logic cal_sign;
  assign cal_high = product[DELAY_W-1:LOW_W] - {CAL_HIGH_W{cal_sign}} - CAL_HIGH_W'(cal_borrow);

  // Add the high half of D - rx_cal to the time word while the read data holds
  logic [HIGH_W-1:0] sum_high;
  assign sum_high = read_stamp[TS_W-1:LOW_W] + acc[TS_W-1:LOW_W] + HIGH_W'(sum_carry);

  always_ff @(posedge clk) begin
    unique case (state)
      T_IDLE: begin
        held <= '{
            tag: in_result.tag,
            valid: in_result.valid,
            chain: in_result.chain,
            snr: in_result.snr,
            los_ratio: in_result.los_ratio,
            flags: in_result.flags,
            causes: in_result.integrity[2:0]
        };
        acc <= TS_W'(in_result.fp_pos);
      end
      T_EPOCH: begin
        epoch <= read_epoch;
        bw <= entry_bw;
      end
      T_TIME: acc <= TS_W'($signed(add_sum[POS_W-1:0]));
      T_MUL1, T_MUL2, T_MUL3, T_MUL4, T_MUL5: acc <= TS_W'($signed(add_sum));
      T_ROUND: acc <= TS_W'(scaled);
      T_SHIFT: acc <= TS_W'($signed(add_sum) >>> 1);
      T_CAL: begin
        acc[LOW_W-1:0] <= add_sum[LOW_W-1:0];
        cal_borrow <= !add_sum[LOW_W];
        cal_sign <= rx_latency[CAL_W-1];
      end
      T_SUM_LOW: begin
        {sum_carry, acc[LOW_W-1:0]} <= add_sum[LOW_W:0];
        acc[TS_W-1:LOW_W] <= HIGH_W'($signed(cal_high));
      end
      T_SUM_HIGH: acc[TS_W-1:LOW_W] <= sum_high;
      default: ;
    endcase
  end

  assign write_toa   = acc;
  assign write_epoch = epoch;
  assign write_chain = held.chain;
  assign write_flags = held.flags;
  assign write_causes = held.causes;
  assign write_snr   = held.snr;
  assign write_los   = held.los_ratio;

endmodule
