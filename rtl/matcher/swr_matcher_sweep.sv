// Matcher timeout sweep

module swr_matcher_sweep
  import swr_pkg::*;
  import swr_matcher_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [TIMER_W-1:0] xchg_timeout,
    input logic [TIMER_W-1:0] report_timeout,

    // Pointer over the busy slots, moved on as each check issues
    input logic [XCHG_SLOTS-1:0] busy,
    input logic take,
    output logic want,
    output slot_t slot,

    // Ticks for the stamps that stage 2 writes
    output logic [STAMP_W-1:0] xchg_tick,
    output logic [STAMP_W-1:0] report_tick,

    // Age of the slot that a check reads, compared in its act cycle
    input logic check_wait,
    input logic check_report,
    input logic [STAMP_W-1:0] check_stamp,
    output logic check_expired
);

  // One bit above the timeout's width, so that the longest tick (a shift of 17) still has
  // eight bits and wraps at 256 like the others
  logic [  TIMER_W:0] now;
  logic [SHIFT_W-1:0] xchg_shift;
  logic [SHIFT_W-1:0] report_shift;
  logic [STAMP_W-1:0] xchg_limit;
  logic [STAMP_W-1:0] report_limit;
  logic [STAMP_W-1:0] xchg_age;
  logic [STAMP_W-1:0] report_age;

  // Scale each timeout to a coarse tick that keeps it under 128 ticks
  // The shift is at least 2, because a tick of four cycles or more keeps the 336 cycles between
  // two checks of a slot under 85 ticks, so the 8-bit age cannot wrap before the check that
  // ends the slot.
  function automatic logic [SHIFT_W-1:0] coarse_shift(logic [TIMER_W-1:0] timeout);
    logic [SHIFT_W-1:0] shift;
    shift = SHIFT_W'(MIN_SHIFT);
    for (int i = STAMP_W - 2 + MIN_SHIFT; i < TIMER_W; i++) begin
      if (timeout[i]) begin
        shift = SHIFT_W'(i - (STAMP_W - 2));
      end
    end
    return shift;
  endfunction

  // Add two ticks to the scaled limit, so that a slot never ends before its timeout
  function automatic logic [STAMP_W-1:0] coarse_limit(logic [TIMER_W-1:0] timeout,
                                                      logic [SHIFT_W-1:0] shift);
    return STAMP_W'(timeout >> shift) + STAMP_W'(2);
  endfunction

  assign xchg_shift = coarse_shift(xchg_timeout);
  assign report_shift = coarse_shift(report_timeout);
  assign xchg_tick = STAMP_W'(now >> xchg_shift);
  assign report_tick = STAMP_W'(now >> report_shift);
  assign xchg_limit = coarse_limit(xchg_timeout, xchg_shift);
  assign report_limit = coarse_limit(report_timeout, report_shift);

  // Run the cycle counter
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now <= '0;
    end else begin
      now <= now + 1'b1;
    end
  end

  // Pass a free slot in one cycle, and a busy one once its check has issued
  assign want = busy[slot];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot <= '0;
    end else if (!want || take) begin
      slot <= slot + 1'b1;
    end
  end

  // Compare the age in ticks of the state the slot waits in
  assign xchg_age = xchg_tick - check_stamp;
  assign report_age = report_tick - check_stamp;
  assign check_expired = (check_wait && xchg_age >= xchg_limit) ||
      (check_report && report_age >= report_limit);

endmodule
