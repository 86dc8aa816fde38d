// Time base counter

module swr_timebase_counter
  import swr_pkg::*;
  import swr_cfg_pkg::*;
(
    input  logic    clk,
    input  logic    rst_n,
    input  tb_cfg_t cfg,
    output ts_t     time_now,
    output epoch_t  epoch_now
);

  localparam int unsigned WHOLE_W = 16;
  localparam int unsigned TRIM_W = 32;
  localparam int unsigned LOW_W = 24;
  localparam int unsigned HIGH_W = TS_W - LOW_W;
  localparam int unsigned ADDEND_W = TRIM_W + 1;

  logic [TS_FRAC_W-1:0] step_frac;
  logic step_carry;
  logic [WHOLE_W-1:0] step_whole;
  logic step_whole_max;
  logic trim1_stb;
  logic load1_stb;
  logic signed [ADDEND_W-1:0] addend;
  logic trim2_stb;
  logic load2_stb;
  logic [TS_FRAC_W-1:0] frac;
  logic carry;
  logic [LOW_W-1:0] whole_low;
  logic low_carry;
  logic [HIGH_W-1:0] whole_high;
  epoch_t epoch;

  // Sum the increment and the rate trim. The step's whole part is kept less
  // the trim's sign, with the fraction's carry beside it, and the addend takes
  // the carry in, so the fraction's carry chain ends in a flop. The whole part
  // wraps in 16 bits, so a carry into the largest one gives zero.
  logic [TS_FRAC_W:0] frac_sum;
  logic [WHOLE_W-1:0] whole_next;
  logic trim_negative;
  assign trim_negative = cfg.rate_trim[TS_FRAC_W-1];
  assign frac_sum = {1'b0, cfg.incr_frac} + {1'b0, cfg.rate_trim};
  assign whole_next = cfg.incr_int - WHOLE_W'(trim_negative);

  // Form the whole-part addend with a pending phase trim, kept signed in 33 bits
  logic signed [ADDEND_W-1:0] addend_next;
  ts_t addend_wide;
  logic step_wrap;
  assign step_wrap = step_carry && step_whole_max;
  assign addend_next = ADDEND_W'({1'b0, step_wrap ? '0 : step_whole}) +
      (trim1_stb ? ADDEND_W'(cfg.phase_trim_ps) : '0) + ADDEND_W'(step_carry && !step_wrap);
  assign addend_wide = TS_W'(addend);

  // Advance the fraction and the whole part, the carry one cycle apart.
  // The whole part is added in two halves. The high half takes the low
  // half's carry one cycle late and the output adds it back, so time_now
  // stays exact while no add spans all 48 bits.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_frac      <= '0;
      step_carry     <= 1'b0;
      step_whole     <= '0;
      step_whole_max <= 1'b0;
      trim1_stb      <= 1'b0;
      load1_stb      <= 1'b0;
      addend         <= '0;
      trim2_stb      <= 1'b0;
      load2_stb      <= 1'b0;
      frac           <= '0;
      carry          <= 1'b0;
      whole_low      <= '0;
      low_carry      <= 1'b0;
      whole_high     <= '0;
      epoch          <= '0;
    end else begin
      step_frac      <= frac_sum[TS_FRAC_W-1:0];
      step_carry     <= frac_sum[TS_FRAC_W];
      step_whole     <= whole_next;
      step_whole_max <= &whole_next;
      trim1_stb      <= cfg.phase_trim_stb;
      load1_stb      <= cfg.load_stb;
      addend         <= addend_next;
      trim2_stb      <= trim1_stb;
      load2_stb      <= load1_stb;

      if (load2_stb) begin
        frac       <= '0;
        carry      <= 1'b0;
        whole_low  <= cfg.load_value[LOW_W-1:0];
        low_carry  <= 1'b0;
        whole_high <= cfg.load_value[TS_W-1:LOW_W];
      end else begin
        {carry, frac} <= {1'b0, frac} + {1'b0, step_frac};
        {low_carry, whole_low} <= {1'b0, whole_low} + {1'b0, addend_wide[LOW_W-1:0]} +
            (LOW_W + 1)'(carry);
        whole_high <= whole_high + addend_wide[TS_W-1:LOW_W] + HIGH_W'(low_carry);
      end

      if (load2_stb || trim2_stb) begin
        epoch <= epoch + 1'b1;
      end
    end
  end

  assign time_now  = {whole_high + HIGH_W'(low_carry), whole_low};
  assign epoch_now = epoch;

endmodule
