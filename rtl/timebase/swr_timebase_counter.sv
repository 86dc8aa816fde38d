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
  localparam int unsigned STEP_W = WHOLE_W + TS_FRAC_W;
  localparam int unsigned TRIM_W = 32;

  logic [STEP_W-1:0] step;
  logic trim1_stb;
  logic [TRIM_W-1:0] trim1_ps;
  logic load1_stb;
  ts_t load1_value;
  ts_t addend;
  logic trim2_stb;
  logic load2_stb;
  ts_t load2_value;
  logic [TS_FRAC_W-1:0] frac;
  logic carry;
  ts_t whole;
  epoch_t epoch;

  // Sum the increment and the rate trim
  logic [STEP_W-1:0] step_next;
  assign step_next = {cfg.incr_int, cfg.incr_frac} +
      {{(STEP_W - TS_FRAC_W) {cfg.rate_trim[TS_FRAC_W-1]}}, cfg.rate_trim};

  // Form the whole-part addend with a pending phase trim
  ts_t addend_next;
  assign addend_next = TS_W'(step[STEP_W-1:TS_FRAC_W]) +
      (trim1_stb ? {{(TS_W - TRIM_W) {trim1_ps[TRIM_W-1]}}, trim1_ps} : '0);

  // Advance the fraction and the whole part, the carry one cycle apart
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step        <= '0;
      trim1_stb   <= 1'b0;
      trim1_ps    <= '0;
      load1_stb   <= 1'b0;
      load1_value <= '0;
      addend      <= '0;
      trim2_stb   <= 1'b0;
      load2_stb   <= 1'b0;
      load2_value <= '0;
      frac        <= '0;
      carry       <= 1'b0;
      whole       <= '0;
      epoch       <= '0;
    end else begin
      step        <= step_next;
      trim1_stb   <= cfg.phase_trim_stb;
      trim1_ps    <= cfg.phase_trim_ps;
      load1_stb   <= cfg.load_stb;
      load1_value <= cfg.load_value;
      addend      <= addend_next;
      trim2_stb   <= trim1_stb;
      load2_stb   <= load1_stb;
      load2_value <= load1_value;

      if (load2_stb) begin
        frac  <= '0;
        carry <= 1'b0;
        whole <= load2_value;
      end else begin
        {carry, frac} <= {1'b0, frac} + {1'b0, step[TS_FRAC_W-1:0]};
        whole <= whole + addend + TS_W'(carry);
      end

      if (load2_stb || trim2_stb) begin
        epoch <= epoch + 1'b1;
      end
    end
  end

  assign time_now  = whole;
  assign epoch_now = epoch;

endmodule
