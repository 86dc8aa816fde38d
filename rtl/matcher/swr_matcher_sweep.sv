// Matcher timeout sweep

module swr_matcher_sweep
  import swr_pkg::*;
  import swr_matcher_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [TIMER_W-1:0] xchg_timeout,
    input logic [TIMER_W-1:0] report_timeout,
    /* verilator lint_off UNUSEDSIGNAL */  // only busy, state and the mark are read
    input mslot_t [XCHG_SLOTS-1:0] slot_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic refresh,
    input slot_t refresh_slot,
    input logic refresh_report,
    output logic expire,
    output slot_t expire_slot
);

  // One bit above the timeout's width, so that the longest tick (a shift of 17) still has
  // eight bits and wraps at 256 like the others
  logic [TIMER_W:0] now;
  logic [XCHG_SLOTS-1:0][STAMP_W-1:0] start_q;
  logic refreshed;
  slot_t refreshed_slot;
  slot_t sweep_slot;
  logic sweep_live_q;
  slot_t sweep_slot_q;
  xstate_e sweep_state_q;
  logic [STAMP_W-1:0] sweep_start_q;
  logic [STAMP_W-1:0] sweep_age;
  logic [SHIFT_W-1:0] xchg_shift;
  logic [SHIFT_W-1:0] report_shift;
  logic [STAMP_W-1:0] xchg_tick;
  logic [STAMP_W-1:0] report_tick;
  logic [STAMP_W-1:0] xchg_limit;
  logic [STAMP_W-1:0] report_limit;
  logic expire_q;
  xstate_e expire_state_q;

  // Scale each timeout to a coarse tick that keeps it under 128 ticks
  function automatic logic [SHIFT_W-1:0] coarse_shift(logic [TIMER_W-1:0] timeout);
    logic [SHIFT_W-1:0] shift;
    shift = '0;
    for (int i = STAMP_W - 1; i < TIMER_W; i++) begin
      if (timeout[i]) begin
        shift = SHIFT_W'(i - (STAMP_W - 2));
      end
    end
    return shift;
  endfunction

  // Add two ticks to a scaled limit, so that a mark never comes before the timeout
  function automatic logic [STAMP_W-1:0] coarse_limit(logic [TIMER_W-1:0] timeout,
                                                      logic [SHIFT_W-1:0] shift);
    return STAMP_W'(timeout >> shift) + ((shift != '0) ? STAMP_W'(2) : '0);
  endfunction

  assign xchg_shift = coarse_shift(xchg_timeout);
  assign report_shift = coarse_shift(report_timeout);
  assign xchg_tick = STAMP_W'(now >> xchg_shift);
  assign report_tick = STAMP_W'(now >> report_shift);
  assign xchg_limit = coarse_limit(xchg_timeout, xchg_shift);
  assign report_limit = coarse_limit(report_timeout, report_shift);

  // Run the cycle counter and the sweeping pointer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now <= '0;
      sweep_slot <= '0;
    end else begin
      now <= now + 1'b1;
      sweep_slot <= sweep_slot + 1'b1;
    end
  end

  // Stamp slots in ticks of the timeout of the state they wait in
  always_ff @(posedge clk) begin
    if (refresh) begin
      start_q[refresh_slot] <= refresh_report ? report_tick : xchg_tick;
    end
  end

  // Remember the slot stamped a cycle ago, to keep the sweep's checks off the stage-2 path
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refreshed <= 1'b0;
      refreshed_slot <= '0;
    end else begin
      refreshed <= refresh;
      refreshed_slot <= refresh_slot;
    end
  end

  // Sweep one slot for timeouts
  // The slot read, the age compare and the mark take a cycle each. A slot stamped, moved
  // or freed before its mark lands keeps running, so a late mark never ends a newer exchange.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_live_q <= 1'b0;
      sweep_slot_q <= '0;
      sweep_state_q <= XS_FREE;
      sweep_start_q <= '0;
      expire_q <= 1'b0;
      expire_slot <= '0;
      expire_state_q <= XS_FREE;
    end else begin
      sweep_live_q <= slot_q[sweep_slot].busy && !slot_q[sweep_slot].expired &&
          (slot_q[sweep_slot].xstate == XS_WAIT || slot_q[sweep_slot].xstate == XS_REPORT);
      sweep_slot_q <= sweep_slot;
      sweep_state_q <= slot_q[sweep_slot].xstate;
      sweep_start_q <= start_q[sweep_slot];
      expire_q <= sweep_live_q && !(refreshed && refreshed_slot == sweep_slot_q) &&
          (sweep_age >= ((sweep_state_q == XS_WAIT) ? xchg_limit : report_limit));
      expire_slot <= sweep_slot_q;
      expire_state_q <= sweep_state_q;
    end
  end

  assign sweep_age = ((sweep_state_q == XS_WAIT) ? xchg_tick : report_tick) - sweep_start_q;

  assign expire = expire_q && !(refreshed && refreshed_slot == expire_slot) &&
      slot_q[expire_slot].busy && !slot_q[expire_slot].expired &&
      slot_q[expire_slot].xstate == expire_state_q;

endmodule
