// Scheduler proof harness

module swr_sched_formal
  import swr_pkg::*;
  import swr_cfg_pkg::*;
  import swr_sched_pkg::*;
#(
    parameter int unsigned NUM_SESSIONS = 4,
    parameter int unsigned WHEEL_SLOTS  = 8,
    parameter int unsigned TICK_CYCLES  = 3,
    parameter bit          SHORT_CONFIG = 1'b0,
    parameter bit          GUIDE        = 1'b0,
    parameter bit          DEEP_COVER   = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic req_ready,
    input logic out_valid,
    input session_t out_session,
    input gen_t out_gen,
    input logic [1:0] out_kind,
    input logic abort_ready,
    input logic close_ready,
    input logic win_req,
    input logic [1:0] win_op,
    input logic [15:0] win_addr,
    input logic [31:0] win_wdata
);

  localparam int unsigned DISPATCH_BOUND = 12 * NUM_SESSIONS + 8;
  localparam int unsigned WAIT_W = $clog2(DISPATCH_BOUND + 2);
  localparam int unsigned SESS_AW = (NUM_SESSIONS > 1) ? $clog2(NUM_SESSIONS) : 1;

  xchg_cfg_t cfg;
  logic mac_fire;
  logic [NUM_SESSIONS-1:0] outstanding;
  logic [NUM_SESSIONS-1:0] retry_wait;
  gen_t issued_gen[NUM_SESSIONS];
  logic [WAIT_W-1:0] wait_q = '0;
  logic [3:0] cycle_q = '0;
  logic prev_out_hold;
  session_t prev_out_session;
  gen_t prev_out_gen;
  logic [1:0] prev_out_kind;
  logic prev_win_hold;
  logic [1:0] prev_win_op;
  logic [15:0] prev_win_addr;
  logic [31:0] prev_win_wdata;
  logic out_legal;
  logic [NUM_SESSIONS-1:0][1:0] issues_q;
  logic [NUM_SESSIONS-1:0][1:0] bursts_q;
  logic burst_end;
  logic all_two_bursts;

  swr_vr_if #(
      .T(mac_req_t)
  ) mac_req (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_xchg_if xchg (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_credit_if credit (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_win_if win (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Fixed configuration and plenty of result space
  always_comb begin
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.tick_cycles = 20'(TICK_CYCLES);
  end

  assign credit.space = 12'd4095;
  assign mac_req.ready = req_ready;
  assign xchg.out_valid = out_valid;
  assign xchg.out_session = out_session;
  assign xchg.out_gen = out_gen;
  assign xchg.out_kind = outcome_e'(out_kind);

  // Tie off the token and stamps, which are only stored and sent on
  assign xchg.out_token = '0;
  assign xchg.out_fu_valid = 1'b0;
  assign xchg.out_fu_t1 = '0;
  assign xchg.out_fu_t4 = '0;
  assign xchg.close_ready = close_ready;
  assign xchg.abort_ready = abort_ready;
  assign xchg.credit_valid = 1'b0;
  assign xchg.credit_count = '0;
  assign win.req = win_req;
  assign win.op = win_op_e'(win_op);
  assign win.addr = win_addr;
  assign win.wdata = win_wdata;

  swr_sched #(
      .NUM_SESSIONS (NUM_SESSIONS),
      .WHEEL_SLOTS  (WHEEL_SLOTS),
      .HAS_INITIATOR(1'b0)
  ) u_sched (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .mac_req        (mac_req.src),
      .xchg           (xchg.sched),
      .credit         (credit.user),
      .win            (win.unit),
      .avg_claim_valid(),
      .avg_claim_ready(1'b0),
      .avg_claim_slot (3'd0),
      .avg_free_valid (),
      .avg_free_slot  (),
      .sweep_busy     ()
  );

  assign mac_fire = mac_req.valid && mac_req.ready;

  // Track sessions in flight and those waiting for a re-send
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
      retry_wait  <= '0;
    end else begin
      if (out_valid && xchg.out_ready && out_kind == 2'(OUT_NEXT)) begin
        outstanding[out_session] <= 1'b0;
      end
      if (out_valid && xchg.out_ready && out_kind == 2'(OUT_RETRY)) begin
        retry_wait[out_session] <= 1'b1;
      end
      if (xchg.abort_valid && abort_ready) begin
        outstanding[xchg.abort_session] <= 1'b0;
        retry_wait[xchg.abort_session]  <= 1'b0;
      end
      if (mac_fire) begin
        outstanding[mac_req.data.session] <= 1'b1;
        retry_wait[mac_req.data.session]  <= 1'b0;
        issued_gen[mac_req.data.session]  <= xchg.open_gen;
      end
    end
  end

  // Count cycles in which the dispatch queue could move but does not
  always_ff @(posedge clk) begin
    if (!rst_n || !u_sched.disp_out_valid || u_sched.disp_pop || mac_fire || out_valid ||
        win_req || !req_ready || u_sched.mcred < 2) begin
      wait_q <= '0;
    end else if (wait_q != '1) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  // Count each session's requests and completed bursts for the cover points
  assign burst_end = u_sched.u_decide.active && u_sched.op_q == OP_OUT &&
      xchg.out_kind == OUT_NEXT && xchg.out_gen == u_sched.st_rd.gen &&
      u_sched.st_rd.state == SS_FLIGHT && u_sched.st_new.count == '0;

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      if (!rst_n) begin
        issues_q[s] <= '0;
        bursts_q[s] <= '0;
      end else begin
        if (mac_fire && 32'(mac_req.data.session) == s && issues_q[s] != '1) begin
          issues_q[s] <= issues_q[s] + 1'b1;
        end
        if (burst_end && 32'(u_sched.op_sess_q) == s && bursts_q[s] != '1) begin
          bursts_q[s] <= bursts_q[s] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    all_two_bursts = 1'b1;
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      all_two_bursts &= bursts_q[s] >= 2'd2;
    end
  end

  // Remember held requests
  always_ff @(posedge clk) begin
    if (cycle_q != '1) begin
      cycle_q <= cycle_q + 1'b1;
    end
    prev_out_hold <= out_valid && !xchg.out_ready;
    prev_out_session <= out_session;
    prev_out_gen <= out_gen;
    prev_out_kind <= out_kind;
    prev_win_hold <= win_req && !win.ack;
    prev_win_op <= win_op;
    prev_win_addr <= win_addr;
    prev_win_wdata <= win_wdata;
  end

  // The matcher answers only exchanges in flight, with their generation
  assign out_legal = (32'(out_session) < NUM_SESSIONS) && outstanding[out_session] &&
      !retry_wait[out_session] && out_gen == issued_gen[out_session] &&
      (out_kind == 2'(OUT_NEXT) || out_kind == 2'(OUT_RETRY));

  // Reset in the first cycle only
  a_reset_first :
  assume property (@(posedge clk) rst_n == (cycle_q != '0));

  a_out_legal :
  assume property (@(posedge clk) !out_valid || out_legal);

  a_out_held :
  assume property (@(posedge clk) !prev_out_hold || (out_valid && out_session == prev_out_session &&
                                                      out_gen == prev_out_gen &&
                                                      out_kind == prev_out_kind));

  a_win_held :
  assume property (@(posedge clk) !prev_win_hold || (win_req && win_op == prev_win_op &&
                                                      win_addr == prev_win_addr &&
                                                      win_wdata == prev_win_wdata));

  // Short periods and bursts, when asked for, to reach later requests sooner
  a_short_config :
  assume property (@(posedge clk) !SHORT_CONFIG || !win_req || win_op != 2'(WIN_WRITE) ||
                   (win_addr[2:0] == 3'd0 && win_wdata[31:29] == '0 && win_wdata[27:2] == '0) ||
                   (win_addr[2:0] == 3'd1 && win_wdata[31:10] == 22'h20 && win_wdata[7:1] == '0));

  a_short_session :
  assume property (@(posedge clk) !SHORT_CONFIG || !win_req || 32'(win_addr >> 3) < NUM_SESSIONS);

  a_abort_pulse :
  assume property (@(posedge clk) !abort_ready || xchg.abort_valid);

  // Narrow the search for cover traces only: the MAC is always ready and the host only
  // configures and starts sessions. Every trace found is also a trace of the full setting.
  a_guide :
  assume property (@(posedge clk) !GUIDE || (req_ready && (!win_req || win_op == 2'(WIN_WRITE) ||
                                                            (win_op == 2'(WIN_ACTION) &&
                                                             win_wdata[1:0] == 2'(ACT_START)))));

  // Never issue a session twice
  p_no_double_issue :
  assert property (@(posedge clk) !(rst_n && mac_fire && !xchg.open_retry &&
                                     outstanding[mac_req.data.session]));

  // A re-send goes only to a session in flight
  p_retry_in_flight :
  assert property (@(posedge clk) !(rst_n && mac_fire && xchg.open_retry &&
                                     !outstanding[mac_req.data.session]));

  // The dispatch queue moves within the bound
  p_dispatch_bound :
  assert property (@(posedge clk) !rst_n || 32'(wait_q) < DISPATCH_BOUND);

  // Requests, re-sends and a session's second request
  c_issue :
  cover property (@(posedge clk) rst_n && mac_fire);

  c_resend :
  cover property (@(posedge clk) rst_n && mac_fire && xchg.open_retry);

  c_second_issue :
  cover property (@(posedge clk) rst_n && mac_fire && !xchg.open_retry &&
                   issues_q[SESS_AW'(mac_req.data.session)] == 2'd1);

  // Two whole bursts of every session, which lie deeper
  if (DEEP_COVER) begin : g_deep_cover
    c_two_bursts :
    cover property (@(posedge clk) rst_n && all_two_bursts);
  end

endmodule
