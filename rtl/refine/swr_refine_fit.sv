// Refinement multipath fit engine

module swr_refine_fit
  import swr_pkg::*;
#(
    localparam int unsigned PATHS    = 5,
    localparam int unsigned SLOTS    = 4,
    localparam int unsigned SMP_W    = CIR_W,
    localparam int unsigned TAU_W    = 14,
    localparam int unsigned PT_W     = 7,
    localparam int unsigned POW_W    = 36,
    localparam int unsigned PIDX_W   = $clog2(PATHS + 1),
    localparam int unsigned FINE_W   = 2 * SMP_W,
    localparam int unsigned PWORD_AW = 8,
    localparam int unsigned PWORD_W  = 64
) (
    input logic clk,
    input logic rst_n,
    input logic abort,

    // Fit request and answer
    input  logic             start,
    input  logic [MAP_W-1:0] map,
    input  logic [     15:0] path_thresh,
    output logic             done,
    output logic [TAU_W-1:0] first_tau,

    // Fine response and pulse table reads
    output logic                fine_rd,
    output logic [    PT_W-1:0] fine_addr,
    input  logic [  FINE_W-1:0] fine_data,
    output logic                pulse_rd,
    output logic [PWORD_AW-1:0] pulse_addr,
    input  logic [ PWORD_W-1:0] pulse_data,

    swr_cmul_if.user cmul,
    swr_arith_if.client div
);

  localparam int unsigned ROUNDS = 12;
  localparam int unsigned HILL_MOVES = 8;
  localparam int unsigned SETTLE = 16;
  localparam int unsigned SCAN_GROUPS = 8;
  localparam int unsigned ORDER_SHIFT = 10;
  localparam int unsigned DIV_BITS = 24;
  localparam int unsigned FRAC_W = TAU_W - PT_W;
  localparam int unsigned DEN_W = POW_W + 2;
  localparam int unsigned SLOT_CW = $clog2(SLOTS + 1);
  localparam int unsigned PROD_W = 37;
  localparam logic [PT_W-1:0] FM_LOW = PT_W'(1);
  localparam logic [PT_W-1:0] FM_HIGH = PT_W'(126);
  localparam logic [PIDX_W-1:0] NO_PATH = PIDX_W'(PATHS);
  localparam logic [FRAC_W:0] Q_MAX = (FRAC_W + 1)'(64);

  typedef enum logic [4:0] {
    S_IDLE,
    S_SCAN,
    S_SCAN_WAIT,
    S_LOCAL,
    S_LOCAL_WAIT,
    S_VERTEX,
    S_NORM,
    S_DIV_REQ,
    S_DIV_WAIT,
    S_COEF,
    S_COEF_WAIT,
    S_STORE,
    S_ROUND,
    S_LOCAL_START,
    S_THRESH_HOLD,
    S_THRESH,
    S_THRESH_WAIT,
    S_SELECT,
    S_DONE
  } state_e;

  state_e state;

  // Path list
  logic [PIDX_W-1:0] held;
  logic [PATHS-1:0][TAU_W-1:0] tau;
  logic [PATHS-1:0][POW_W-1:0] pw;
  logic signed [PATHS-1:0][SMP_W-1:0] u_re;
  logic signed [PATHS-1:0][SMP_W-1:0] u_im;
  logic signed [PATHS-1:0][SMP_W-1:0] v_re;
  logic signed [PATHS-1:0][SMP_W-1:0] v_im;

  // Loop state
  logic scanning;
  logic [2:0] scan_group;
  logic [PT_W-1:0] scan_best;
  logic [POW_W-1:0] scan_power;
  logic refit;
  logic [PIDX_W-1:0] current;
  logic [3:0] round;
  logic moved;
  logic [PT_W-1:0] fm;
  logic [3:0] moves;

  // Candidate path
  logic [TAU_W-1:0] new_tau;
  logic signed [SMP_W-1:0] new_re;
  logic signed [SMP_W-1:0] new_im;
  logic [POW_W-1:0] new_pw;
  logic signed [SMP_W-1:0] new_v_re;
  logic signed [SMP_W-1:0] new_v_im;

  // Evaluation unit
  logic eval_start;
  logic [SLOTS-1:0][PT_W-1:0] eval_point;
  logic [SLOT_CW-1:0] eval_count;
  logic [PIDX_W-1:0] eval_exclude;
  logic eval_done;
  /* verilator lint_off UNUSEDSIGNAL */  // only the centre point gives the amplitude
  logic signed [SLOTS-1:0][SMP_W-1:0] eval_re;
  logic signed [SLOTS-1:0][SMP_W-1:0] eval_im;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SLOTS-1:0][POW_W-1:0] eval_power;
  logic aux_start;
  logic signed [SMP_W-1:0] aux_a_re;
  logic signed [SMP_W-1:0] aux_a_im;
  logic signed [SMP_W-1:0] aux_b_re;
  logic aux_done;
  logic signed [PROD_W-1:0] aux_p_re;
  logic signed [PROD_W-1:0] aux_p_im;

  swr_refine_eval #(
      .PATHS(PATHS),
      .SLOTS(SLOTS)
  ) u_eval (
      .clk       (clk),
      .rst_n     (rst_n),
      .abort     (abort),
      .start     (eval_start),
      .point     (eval_point),
      .count     (eval_count),
      .exclude   (eval_exclude),
      .done      (eval_done),
      .e_re      (eval_re),
      .e_im      (eval_im),
      .power     (eval_power),
      .aux_start (aux_start),
      .aux_a_re  (aux_a_re),
      .aux_a_im  (aux_a_im),
      .aux_b_re  (aux_b_re),
      .aux_b_im  ('0),
      .aux_done  (aux_done),
      .aux_p_re  (aux_p_re),
      .aux_p_im  (aux_p_im),
      .held      (held),
      .tau       (tau),
      .u_re      (u_re),
      .u_im      (u_im),
      .v_re      (v_re),
      .v_im      (v_im),
      .map       (map),
      .fine_rd   (fine_rd),
      .fine_addr (fine_addr),
      .fine_data (fine_data),
      .pulse_rd  (pulse_rd),
      .pulse_addr(pulse_addr),
      .pulse_data(pulse_data),
      .cmul      (cmul)
  );

  // Strongest path held
  logic [PATHS-1:0][POW_W-1:0] held_pw;
  logic [PATHS-1:0] leads;
  logic [POW_W-1:0] strongest_now;
  logic [POW_W-1:0] strongest;

  // Compare every pair at once, so the maximum is one comparator deep
  always_comb begin
    for (int k = 0; k < PATHS; k++) begin
      held_pw[k] = (PIDX_W'(k) < held) ? pw[k] : '0;
    end
    for (int i = 0; i < PATHS; i++) begin
      leads[i] = 1'b1;
      for (int j = 0; j < PATHS; j++) begin
        if (j < i && held_pw[i] <= held_pw[j]) begin
          leads[i] = 1'b0;
        end
        if (j > i && held_pw[i] < held_pw[j]) begin
          leads[i] = 1'b0;
        end
      end
    end
    strongest_now = '0;
    for (int k = 0; k < PATHS; k++) begin
      strongest_now = strongest_now | ({POW_W{leads[k]}} & held_pw[k]);
    end
  end

  // Register the maximum every cycle. The path list changes only in S_ROUND,
  // so a round that writes a path and then goes to the threshold waits in
  // S_THRESH_HOLD for the new maximum.
  always_ff @(posedge clk) begin
    strongest <= strongest_now;
  end

  // Points of a scan group or a local fit
  always_comb begin
    eval_point = '0;
    if (scanning) begin
      for (int s = 0; s < SLOTS; s++) begin
        eval_point[s] = PT_W'(2 + 4 * (SLOTS * scan_group + s));
      end
      eval_count   = SLOT_CW'(SLOTS);
      eval_exclude = NO_PATH;
    end else begin
      eval_point[0] = fm - 1'b1;
      eval_point[1] = fm;
      eval_point[2] = fm + 1'b1;
      eval_count = SLOT_CW'(3);
      eval_exclude = refit ? current : NO_PATH;
    end
  end

  assign eval_start = (state == S_SCAN) || (state == S_LOCAL);

  // Vertex of the parabola through the three powers
  logic signed [DEN_W-1:0] den;
  logic signed [DEN_W-1:0] num;
  logic [DEN_W-1:0] num_mag;
  logic [5:0] den_len;
  logic [5:0] norm_shift;
  logic [DEN_W-1:0] div_a;
  logic [31:0] div_b;
  logic num_negative;
  logic den_positive;
  logic [FRAC_W:0] quotient;

  always_comb begin
    den_len = '0;
    for (int i = 0; i < DEN_W; i++) begin
      if (den[i]) begin
        den_len = 6'(i + 1);
      end
    end
  end

  assign norm_shift = (den_len > 6'(DIV_BITS)) ? den_len - 6'(DIV_BITS) : '0;
  assign num_mag = num[DEN_W-1] ? DEN_W'(-num) : DEN_W'(num);

  assign div.req_valid = (state == S_DIV_REQ);
  assign div.req_signed = 1'b0;
  assign div.a = 48'(div_a) << 6;
  assign div.b = div_b;

  // Candidate position from the offset
  logic [ TAU_W-1:0] vertex_tau;
  logic [FRAC_W-1:0] weight;

  assign vertex_tau = num_negative ? {fm, 7'b0} - TAU_W'(quotient) : {fm, 7'b0} + TAU_W'(quotient);
  assign weight = new_tau[FRAC_W-1:0];

  // Coefficients and the threshold product share the auxiliary port
  assign aux_start = (state == S_COEF) || (state == S_THRESH);
  assign aux_a_re = (state == S_THRESH) ? SMP_W'(strongest >> 19) : new_re;
  assign aux_a_im = (state == S_THRESH) ? '0 : new_im;
  assign aux_b_re = (state == S_THRESH) ? SMP_W'(path_thresh) : SMP_W'(weight);

  // Move test after a local evaluation
  logic go_left;
  logic go_right;
  logic [TAU_W-1:0] tau_change;
  logic [PT_W-1:0] round_start;

  assign go_left = moves < 4'(HILL_MOVES) && eval_power[0] > eval_power[1] && fm > FM_LOW;
  assign go_right = moves < 4'(HILL_MOVES) && eval_power[2] > eval_power[1] && fm < FM_HIGH;
  assign tau_change = (new_tau > tau[current]) ? new_tau - tau[current] : tau[current] - new_tau;
  assign round_start = PT_W'((15'(tau[current]) + 15'(64)) >> FRAC_W);

  // First path selection
  logic [PROD_W-1:0] limit;
  logic [PIDX_W-1:0] select_index;
  logic found;

  // Form the parabola terms in every cycle, so the move test stays off their
  // path. S_VERTEX uses them only after the last local evaluation.
  always_ff @(posedge clk) begin
    den <= DEN_W'({1'b0, eval_power[1], 1'b0}) - DEN_W'(eval_power[0]) - DEN_W'(eval_power[2]);
    num <= DEN_W'(eval_power[2]) - DEN_W'(eval_power[0]);
  end

  // Sequence the extraction
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      state <= S_IDLE;
      done  <= 1'b0;
      held  <= '0;
    end else begin
      done <= 1'b0;
      unique case (state)
        S_IDLE: begin
          if (start) begin
            held <= '0;
            scan_group <= '0;
            scan_power <= '0;
            scan_best <= '0;
            scanning <= 1'b1;
            state <= S_SCAN;
          end
        end
        S_SCAN: begin
          state <= S_SCAN_WAIT;
        end
        S_SCAN_WAIT: begin
          if (eval_done) begin
            logic [ PT_W-1:0] best;
            logic [POW_W-1:0] best_power;
            best = scan_best;
            best_power = scan_power;
            for (int s = 0; s < SLOTS; s++) begin
              if (eval_power[s] > best_power || (scan_group == '0 && s == 0)) begin
                best = PT_W'(2 + 4 * (SLOTS * scan_group + s));
                best_power = eval_power[s];
              end
            end
            scan_best  <= best;
            scan_power <= best_power;
            if (scan_group == 3'(SCAN_GROUPS - 1)) begin
              fm <= (best < FM_LOW) ? FM_LOW : (best > FM_HIGH) ? FM_HIGH : best;
              moves <= '0;
              refit <= 1'b0;
              scanning <= 1'b0;
              state <= S_LOCAL;
            end else begin
              scan_group <= scan_group + 1'b1;
              state <= S_SCAN;
            end
          end
        end
        S_LOCAL: begin
          state <= S_LOCAL_WAIT;
        end
        S_LOCAL_WAIT: begin
          if (eval_done) begin
            if (go_left) begin
              fm <= fm - 1'b1;
              moves <= moves + 1'b1;
              state <= S_LOCAL;
            end else if (go_right) begin
              fm <= fm + 1'b1;
              moves <= moves + 1'b1;
              state <= S_LOCAL;
            end else begin
              new_re <= eval_re[1];
              new_im <= eval_im[1];
              new_pw <= eval_power[1];
              state  <= S_VERTEX;
            end
          end
        end
        S_VERTEX: begin
          num_negative <= num[DEN_W-1];
          den_positive <= !den[DEN_W-1] && den != '0;
          div_a <= num_mag >> norm_shift;
          div_b <= 32'(den >> norm_shift);
          state <= S_NORM;
        end
        S_NORM: begin
          if (den_positive) begin
            state <= S_DIV_REQ;
          end else begin
            quotient <= '0;
            state <= S_COEF_WAIT;
          end
        end
        S_DIV_REQ: begin
          if (div.req_ready) begin
            state <= S_DIV_WAIT;
          end
        end
        S_DIV_WAIT: begin
          if (div.rsp_valid) begin
            quotient <= (div.r0 > 48'(Q_MAX)) ? Q_MAX : (FRAC_W + 1)'(div.r0);
            state <= S_COEF_WAIT;
          end
        end
        S_COEF_WAIT: begin
          new_tau <= vertex_tau;
          state   <= S_COEF;
        end
        S_COEF: begin
          state <= S_STORE;
        end
        S_STORE: begin
          if (aux_done) begin
            new_v_re <= SMP_W'((aux_p_re + PROD_W'(64)) >>> FRAC_W);
            new_v_im <= SMP_W'((aux_p_im + PROD_W'(64)) >>> FRAC_W);
            state <= S_ROUND;
          end
        end
        S_ROUND: begin
          if (!refit && held != '0 && {new_pw, ORDER_SHIFT'(0)} < {ORDER_SHIFT'(0), strongest}) begin
            state <= S_THRESH;
          end else begin
            logic [PIDX_W-1:0] slot;
            logic [PIDX_W-1:0] count;
            logic any_moved;
            slot  = refit ? current : held;
            count = refit ? held : held + 1'b1;
            tau[slot] <= new_tau;
            pw[slot] <= new_pw;
            v_re[slot] <= new_v_re;
            v_im[slot] <= new_v_im;
            u_re[slot] <= new_re - new_v_re;
            u_im[slot] <= new_im - new_v_im;
            held <= count;
            any_moved = refit ? (moved || tau_change >= TAU_W'(SETTLE)) : 1'b0;
            if (!refit) begin
              round   <= '0;
              moved   <= 1'b0;
              current <= '0;
              refit   <= 1'b1;
              state   <= S_LOCAL_START;
            end else if (current + 1'b1 < held) begin
              moved   <= any_moved;
              current <= current + 1'b1;
              state   <= S_LOCAL_START;
            end else if (any_moved && round != 4'(ROUNDS - 1)) begin
              moved   <= 1'b0;
              round   <= round + 1'b1;
              current <= '0;
              state   <= S_LOCAL_START;
            end else if (held == NO_PATH) begin
              state <= S_THRESH_HOLD;
            end else begin
              scan_group <= '0;
              scan_power <= '0;
              scan_best <= '0;
              refit <= 1'b0;
              scanning <= 1'b1;
              state <= S_SCAN;
            end
          end
        end
        S_LOCAL_START: begin
          fm <= (round_start < FM_LOW) ? FM_LOW : (round_start > FM_HIGH) ? FM_HIGH : round_start;
          moves <= '0;
          state <= S_LOCAL;
        end
        S_THRESH_HOLD: begin
          state <= S_THRESH;
        end
        S_THRESH: begin
          state <= S_THRESH_WAIT;
        end
        S_THRESH_WAIT: begin
          if (aux_done) begin
            limit <= PROD_W'(aux_p_re);
            select_index <= '0;
            found <= 1'b0;
            state <= S_SELECT;
          end
        end
        S_SELECT: begin
          if ((PROD_W'(pw[select_index] >> 3) >= limit) &&
              (!found || tau[select_index] < first_tau)) begin
            first_tau <= tau[select_index];
            found <= 1'b1;
          end
          select_index <= select_index + 1'b1;
          if (select_index + 1'b1 >= held) begin
            state <= S_DONE;
          end
        end
        S_DONE: begin
          done  <= 1'b1;
          state <= S_IDLE;
        end
        default: state <= S_IDLE;
      endcase
    end
  end

endmodule
