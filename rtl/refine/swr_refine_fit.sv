// Refinement multipath fit engine

module swr_refine_fit
  import swr_pkg::*;
#(
    localparam int unsigned PATHS    = 5,
    localparam int unsigned SLOTS    = 3,
    localparam int unsigned SMP_W    = CIR_W,
    localparam int unsigned TAU_W    = 14,
    localparam int unsigned PT_W     = 7,
    localparam int unsigned POW_W    = 36,
    localparam int unsigned PIDX_W   = $clog2(PATHS + 1),
    localparam int unsigned FINE_W   = 2 * SMP_W,
    localparam int unsigned PWORD_AW = 7,
    localparam int unsigned PWORD_W  = 64,
    localparam int unsigned LIST_AW  = 5,
    localparam int unsigned LIST_W   = 2 * SMP_W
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

    swr_cmul_if.user cmul
);

  localparam int unsigned ROUNDS = 12;
  localparam int unsigned REFITS = 80;
  localparam int unsigned NEW_MOVES = 4;
  localparam int unsigned ROUND_MOVES = 1;
  localparam int unsigned SETTLE = 16;
  localparam int unsigned SCAN_POINTS = 32;
  localparam int unsigned SCAN_FIRST = 2;
  localparam int unsigned SCAN_GROUPS = (SCAN_POINTS + SLOTS - 1) / SLOTS;
  localparam int unsigned ORDER_SHIFT = 10;
  localparam int unsigned DIV_BITS = 24;
  localparam int unsigned Q_BITS = 6;
  localparam int unsigned FRAC_W = TAU_W - PT_W;
  localparam int unsigned DEN_W = POW_W + 2;
  localparam int unsigned SPLIT = DEN_W / 2;
  localparam int unsigned POW_HALF_W = POW_W / 2;
  localparam int unsigned REM_W = DIV_BITS + 1;
  localparam int unsigned SLOT_IW = $clog2(SLOTS);
  localparam int unsigned PROD_W = 37;
  localparam int unsigned THRESH_SHIFT = 19;
  localparam int unsigned FIELD_W = LIST_AW - PIDX_W;
  localparam logic [PT_W-1:0] FM_LOW = PT_W'(1);
  localparam logic [PT_W-1:0] FM_HIGH = PT_W'(126);
  localparam logic [PIDX_W-1:0] NO_PATH = PIDX_W'(PATHS);
  localparam logic [Q_BITS:0] Q_MAX = (Q_BITS + 1)'(64);
  localparam logic [FIELD_W-1:0] FIELD_POWER = FIELD_W'(2);

  typedef enum logic [4:0] {
    S_IDLE,
    S_SCAN,
    S_SCAN_WAIT,
    S_LOCAL,
    S_LOCAL_WAIT,
    S_SPREAD,
    S_NORM,
    S_DIVIDE,
    S_TAU,
    S_COEF,
    S_STORE,
    S_ROUND,
    S_NEXT,
    S_STRONGEST,
    S_STRONGEST_LAST,
    S_THRESH,
    S_THRESH_WAIT,
    S_SELECT,
    S_SELECT_LAST
  } state_e;

  typedef enum logic {
    M_FLOOR,
    M_FINISH
  } after_max_e;

  state_e state;

  // Path list. The positions stay in flops, because the residual walk reads
  // one path's position in the cycle that it reads another path's
  // coefficient. Coefficients and powers sit in the list's register file.
  logic [PIDX_W-1:0] held;
  logic [PATHS-1:0][TAU_W-1:0] tau;

  // One position read, guarded so that an index past the list reads zero.
  // The residual walk, the selection and the round each use it in states of
  // their own.
  logic [PIDX_W-1:0] tau_index;
  logic [PIDX_W-1:0] eval_tau_index;
  logic [PIDX_W-1:0] back_index;
  logic [TAU_W-1:0] tau_read;

  always_comb begin
    tau_read = '0;
    for (int k = 0; k < PATHS; k++) begin
      if (tau_index == PIDX_W'(k)) begin
        tau_read = tau[k];
      end
    end
  end

  // Compare powers in two halves, so that no carry chain spans the word
  function automatic logic above(logic [POW_W-1:0] a, logic [POW_W-1:0] b);
    return (a[POW_W-1:POW_HALF_W] > b[POW_W-1:POW_HALF_W]) ||
        ((a[POW_W-1:POW_HALF_W] == b[POW_W-1:POW_HALF_W]) &&
         (a[POW_HALF_W-1:0] > b[POW_HALF_W-1:0]));
  endfunction

  // Loop state
  logic [$clog2(SCAN_GROUPS)-1:0] scan_group;
  logic [PT_W-1:0] scan_best;
  logic refit;
  logic [PIDX_W-1:0] current;
  logic [3:0] round;
  logic [$clog2(REFITS+1)-1:0] refits;
  logic moved;
  logic [PT_W-1:0] fm;
  logic [2:0] moves;
  logic [SLOT_IW-1:0] minus_slot;
  logic [SLOT_IW-1:0] centre_slot;
  logic [SLOT_IW-1:0] plus_slot;
  after_max_e after_max;
  logic [PIDX_W-1:0] list_index;

  // Candidate path. best_power is the scan's best, then the candidate's
  // power. new_re and new_im hold the amplitude a, then u = a - v once v is
  // known.
  logic [TAU_W-1:0] new_tau;
  logic signed [SMP_W-1:0] new_re;
  logic signed [SMP_W-1:0] new_im;
  logic [POW_W-1:0] best_power;

  // Evaluation unit
  logic eval_start;
  logic [SLOTS-1:0][PT_W-1:0] eval_point;
  logic [SLOTS-1:0] eval_mask;
  logic [PIDX_W-1:0] eval_exclude;
  logic eval_done;
  logic signed [SMP_W-1:0] eval_re;
  logic signed [SMP_W-1:0] eval_im;
  logic eval_landed;
  logic [SLOT_IW-1:0] eval_landed_slot;
  logic [POW_W-1:0] eval_landed_power;
  logic aux_start;
  logic signed [SMP_W-1:0] aux_a_re;
  logic signed [SMP_W-1:0] aux_a_im;
  logic signed [SMP_W-1:0] aux_b_re;
  logic aux_done;
  logic signed [PROD_W-1:0] aux_p_re;
  logic signed [PROD_W-1:0] aux_p_im;
  logic eval_list_rd;
  logic selecting;
  logic [LIST_AW-1:0] eval_list_addr;

  // Path list register file
  logic list_rd;
  logic [LIST_AW-1:0] list_raddr;
  logic [LIST_W-1:0] list_rdata;
  logic list_we;
  logic [LIST_AW-1:0] list_waddr;
  logic [LIST_W-1:0] list_wdata;

  swr_refine_eval #(
      .PATHS(PATHS),
      .SLOTS(SLOTS)
  ) u_eval (
      .clk         (clk),
      .rst_n       (rst_n),
      .abort       (abort),
      .start       (eval_start),
      .point       (eval_point),
      .mask        (eval_mask),
      .exclude     (eval_exclude),
      .done        (eval_done),
      .pick        (centre_slot),
      .e_re        (eval_re),
      .e_im        (eval_im),
      .landed      (eval_landed),
      .landed_slot (eval_landed_slot),
      .landed_power(eval_landed_power),
      .aux_start   (aux_start),
      .aux_a_re    (aux_a_re),
      .aux_a_im    (aux_a_im),
      .aux_b_re    (aux_b_re),
      .aux_done    (aux_done),
      .aux_p_re    (aux_p_re),
      .aux_p_im    (aux_p_im),
      .held        (held),
      .tau_index   (eval_tau_index),
      .tau_value   (tau_read),
      .list_rd     (eval_list_rd),
      .list_addr   (eval_list_addr),
      .list_data   (list_rdata),
      .map         (map),
      .fine_rd     (fine_rd),
      .fine_addr   (fine_addr),
      .fine_data   (fine_data),
      .pulse_rd    (pulse_rd),
      .pulse_addr  (pulse_addr),
      .pulse_data  (pulse_data),
      .cmul        (cmul)
  );

  assign eval_start = (state == S_SCAN) || (state == S_LOCAL);
  assign selecting = (state == S_SELECT) || (state == S_SELECT_LAST);
  assign tau_index    = (state == S_SCAN_WAIT || state == S_LOCAL_WAIT) ? eval_tau_index :
      selecting ? back_index : current;
  assign eval_exclude = refit ? current : NO_PATH;

  // Points and slots of the next group
  logic [SLOTS-1:0][PT_W-1:0] point;
  logic [SLOTS-1:0] group_mask;

  assign eval_point = point;
  assign eval_mask  = group_mask;

  // Keep the powers of a local fit by their place around fm. A power lands in
  // the place of its slot, and a move shifts the two powers that it keeps.
  // The two never meet, because every power of a group has landed before the
  // group's done.
  logic [POW_W-1:0] p_minus;
  logic [POW_W-1:0] p_centre;
  logic [POW_W-1:0] p_plus;
  logic [ PT_W-1:0] move_limit;
  logic             move_left;
  logic             move_right;

  function automatic logic [PT_W-1:0] point_at(logic [SLOT_IW-1:0] index);
    point_at = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (index == SLOT_IW'(s)) begin
        point_at = point[s];
      end
    end
  endfunction

  assign move_limit = refit ? PT_W'(ROUND_MOVES) : PT_W'(NEW_MOVES);

  // Move test after a local evaluation. The power compares are registered
  // every cycle, a cycle ahead of their use: the evaluation's powers settle
  // at least a cycle before its done, and the slots change only on a move.
  logic minus_above;
  logic plus_above;
  logic go_left;
  logic go_right;

  always_ff @(posedge clk) begin
    minus_above <= p_minus > p_centre;
    plus_above  <= p_plus > p_centre;
  end

  assign go_left = PT_W'(moves) < move_limit && minus_above && fm > FM_LOW;
  assign go_right = PT_W'(moves) < move_limit && plus_above && fm < FM_HIGH;
  assign move_left = (state == S_LOCAL_WAIT) && eval_done && go_left;
  assign move_right = (state == S_LOCAL_WAIT) && eval_done && !go_left && go_right;

  always_ff @(posedge clk) begin
    if (move_left) begin
      p_centre <= p_minus;
      p_plus   <= p_centre;
    end else if (move_right) begin
      p_minus  <= p_centre;
      p_centre <= p_plus;
    end else if (eval_landed) begin
      if (eval_landed_slot == minus_slot) begin
        p_minus <= eval_landed_power;
      end
      if (eval_landed_slot == centre_slot) begin
        p_centre <= eval_landed_power;
      end
      if (eval_landed_slot == plus_slot) begin
        p_plus <= eval_landed_power;
      end
    end
  end

  // Vertex of the parabola through the three powers, one add per stage
  logic signed [DEN_W-1:0] num;
  logic [DEN_W-1:0] side;
  logic [2:0] spread;
  logic side_carry;
  logic num_carry;
  logic den_carry;
  logic [DEN_W-1:0] plus_wide;
  logic [DEN_W-1:0] minus_wide;
  logic [DEN_W-1:0] twice_wide;

  assign plus_wide  = DEN_W'(p_plus);
  assign minus_wide = DEN_W'(p_minus);
  assign twice_wide = {1'b0, best_power, 1'b0};
  logic [5:0] den_len;
  logic [5:0] norm_shift;
  logic [DEN_W-1:0] num_mag;
  logic num_negative;
  logic den_positive;
  logic [Q_BITS:0] quotient;
  logic [2:0] div_count;
  logic [REM_W:0] rem_twice;

  always_comb begin
    den_len = '0;
    for (int i = 0; i < DEN_W; i++) begin
      if (side[i]) begin
        den_len = 6'(i + 1);
      end
    end
  end

  assign norm_shift = (den_len > 6'(DIV_BITS)) ? den_len - 6'(DIV_BITS) : '0;
  assign num_mag = num[DEN_W-1] ? DEN_W'(-num) : DEN_W'(num);
  assign rem_twice = {num[REM_W-1:0], 1'b0};

  // Candidate position from the offset
  logic [ TAU_W-1:0] vertex_tau;
  logic [FRAC_W-1:0] weight;

  assign vertex_tau = num_negative ? {fm, 7'b0} - TAU_W'(quotient) : {fm, 7'b0} + TAU_W'(quotient);
  assign weight = new_tau[FRAC_W-1:0];

  // Coefficients and the threshold product share the auxiliary port
  logic [POW_W-1:0] strongest;

  assign aux_start = (state == S_COEF) || (state == S_THRESH);
  assign aux_a_re  = (state == S_THRESH) ? SMP_W'(strongest >> THRESH_SHIFT) : new_re;
  assign aux_a_im  = (state == S_THRESH) ? '0 : new_im;
  assign aux_b_re  = (state == S_THRESH) ? SMP_W'(path_thresh) : SMP_W'(weight);

  // Form v = (a w + 64) >> 7 and u = a - v. The rounding bit enters u as the
  // carry in of a single add, because a - floor - bit equals a + ~floor + !bit.
  logic signed [SMP_W-1:0] floor_re;
  logic signed [SMP_W-1:0] floor_im;
  logic signed [SMP_W-1:0] v_re;
  logic signed [SMP_W-1:0] v_im;
  logic signed [SMP_W-1:0] u_re;
  logic signed [SMP_W-1:0] u_im;

  assign floor_re = aux_p_re[FRAC_W+:SMP_W];
  assign floor_im = aux_p_im[FRAC_W+:SMP_W];
  assign v_re = floor_re + SMP_W'(aux_p_re[FRAC_W-1]);
  assign v_im = floor_im + SMP_W'(aux_p_im[FRAC_W-1]);
  assign u_re = new_re + ~floor_re + SMP_W'(!aux_p_re[FRAC_W-1]);
  assign u_im = new_im + ~floor_im + SMP_W'(!aux_p_im[FRAC_W-1]);

  // Round bookkeeping
  logic [PIDX_W-1:0] write_slot;
  logic [ TAU_W-1:0] current_tau;
  logic [ TAU_W-1:0] tau_change;
  logic [  PT_W-1:0] round_start;
  logic [PIDX_W-1:0] list_next;
  logic              keep_path;

  assign write_slot  = refit ? current : held;
  assign current_tau = tau_read;
  assign tau_change  = (new_tau > current_tau) ? new_tau - current_tau : current_tau - new_tau;

  // Register the settle test every cycle, a cycle ahead of its use, because
  // the cycle before a round sees the same path and candidate
  logic far_move;

  always_ff @(posedge clk) begin
    far_move <= tau_change >= TAU_W'(SETTLE);
  end
  assign round_start = PT_W'((15'(current_tau) + 15'(64)) >> FRAC_W);
  assign list_next = list_index + 1'b1;
  assign keep_path = refit || held == '0 ||
      {best_power, ORDER_SHIFT'(0)} >= {ORDER_SHIFT'(0), strongest};

  // Write the power with the coefficient request, v when its product lands
  // and u when the path is kept. A new path writes the free entry past the
  // list, so a path that is then dropped leaves nothing behind.
  always_comb begin
    list_we = 1'b0;
    list_waddr = {write_slot, FIELD_W'(0)};
    list_wdata = {new_re, new_im};
    if (state == S_COEF) begin
      list_we = 1'b1;
      list_waddr = {write_slot, FIELD_POWER};
      list_wdata = LIST_W'(best_power);
    end else if (state == S_STORE && aux_done) begin
      list_we = 1'b1;
      list_waddr = {write_slot, FIELD_W'(1)};
      list_wdata = {v_re, v_im};
    end else if (state == S_ROUND && keep_path) begin
      list_we = 1'b1;
    end
  end

  // Read the walk's coefficients, or one power a cycle for the strongest path
  // and the selection
  logic fit_list_rd;
  logic list_back;
  logic [POW_W-1:0] back_power;

  assign fit_list_rd = (state == S_STRONGEST) || (state == S_SELECT);
  assign list_rd = fit_list_rd || eval_list_rd;
  assign list_raddr = fit_list_rd ? {list_index, FIELD_POWER} : eval_list_addr;
  assign back_power = POW_W'(list_rdata);

  swr_ram_1r1w #(
      .DEPTH(1 << LIST_AW),
      .WIDTH(LIST_W),
      .MACRO(1'b1)
  ) u_list (
      .clk  (clk),
      .re   (list_rd),
      .raddr(list_raddr),
      .rdata(list_rdata),
      .we   (list_we),
      .waddr(list_waddr),
      .wdata(list_wdata)
  );

  always_ff @(posedge clk) begin
    back_index <= list_index;
  end

  // First path selection
  logic found;

  // Sequence the extraction
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      state     <= S_IDLE;
      done      <= 1'b0;
      held      <= '0;
      spread    <= '0;
      list_back <= 1'b0;
    end else begin
      done      <= 1'b0;
      spread    <= {spread[1:0], 1'b0};
      list_back <= fit_list_rd;
      unique case (state)
        S_IDLE: begin
          if (start) begin
            held <= '0;
            refits <= '0;
            scan_group <= '0;
            best_power <= '0;
            scan_best <= PT_W'(SCAN_FIRST);
            refit <= 1'b0;
            group_mask <= '1;
            for (int s = 0; s < SLOTS; s++) begin
              point[s] <= PT_W'(SCAN_FIRST + 4 * s);
            end
            state <= S_SCAN;
          end
        end
        S_SCAN: begin
          state <= S_SCAN_WAIT;
        end
        S_SCAN_WAIT: begin
          // Keep the first point of largest power as the powers land
          if (eval_landed && eval_landed_power > best_power) begin
            scan_best  <= point_at(eval_landed_slot);
            best_power <= eval_landed_power;
          end
          if (eval_done) begin
            if (scan_group == ($clog2(SCAN_GROUPS))'(SCAN_GROUPS - 1)) begin
              fm <= (scan_best < FM_LOW) ? FM_LOW : (scan_best > FM_HIGH) ? FM_HIGH : scan_best;
              moves <= '0;
              state <= S_NEXT;
            end else begin
              scan_group <= scan_group + 1'b1;
              for (int s = 0; s < SLOTS; s++) begin
                point[s] <= point[s] + PT_W'(4 * SLOTS);
              end
              if (scan_group == ($clog2(SCAN_GROUPS))'(SCAN_GROUPS - 2)) begin
                group_mask <= SLOTS'((1 << (SCAN_POINTS - SLOTS * (SCAN_GROUPS - 1))) - 1);
              end
              state <= S_SCAN;
            end
          end
        end
        S_LOCAL: begin
          state <= S_LOCAL_WAIT;
        end
        S_LOCAL_WAIT: begin
          if (eval_done) begin
            // A move reuses two points and evaluates only the new one
            if (go_left) begin
              fm <= fm - 1'b1;
              moves <= moves + 1'b1;
              minus_slot <= plus_slot;
              centre_slot <= minus_slot;
              plus_slot <= centre_slot;
              for (int s = 0; s < SLOTS; s++) begin
                if (plus_slot == SLOT_IW'(s)) begin
                  point[s] <= fm - PT_W'(2);
                end
              end
              group_mask <= SLOTS'(1) << plus_slot;
              state <= S_LOCAL;
            end else if (go_right) begin
              fm <= fm + 1'b1;
              moves <= moves + 1'b1;
              minus_slot <= centre_slot;
              centre_slot <= plus_slot;
              plus_slot <= minus_slot;
              for (int s = 0; s < SLOTS; s++) begin
                if (minus_slot == SLOT_IW'(s)) begin
                  point[s] <= fm + PT_W'(2);
                end
              end
              group_mask <= SLOTS'(1) << minus_slot;
              state <= S_LOCAL;
            end else begin
              new_re <= eval_re;
              new_im <= eval_im;
              best_power <= p_centre;
              spread <= 3'b001;
              state <= S_SPREAD;
            end
          end
        end
        S_SPREAD: begin
          if (spread[2]) begin
            state <= S_NORM;
          end
        end
        S_NORM: begin
          num_negative <= num[DEN_W-1];
          den_positive <= !side[DEN_W-1] && side != '0;
          num <= num_mag >> norm_shift;
          side <= side >> norm_shift;
          quotient <= '0;
          div_count <= 3'(Q_BITS);
          state <= S_DIVIDE;
        end
        S_DIVIDE: begin
          // Restoring division, one quotient bit a cycle; q of 64 or more is 64
          if (!den_positive) begin
            quotient <= '0;
            state <= S_TAU;
          end else if (div_count == 3'(Q_BITS) && num >= side) begin
            quotient <= Q_MAX;
            state <= S_TAU;
          end else begin
            if (div_count != 3'(Q_BITS)) begin
              if (DEN_W'(rem_twice) >= side) begin
                num <= DEN_W'(rem_twice) - side;
                quotient <= {quotient[Q_BITS-1:0], 1'b1};
              end else begin
                num <= DEN_W'(rem_twice);
                quotient <= {quotient[Q_BITS-1:0], 1'b0};
              end
            end
            div_count <= div_count - 1'b1;
            if (div_count == 3'd0) begin
              state <= S_TAU;
            end
          end
        end
        S_TAU: begin
          new_tau <= vertex_tau;
          state   <= S_COEF;
        end
        S_COEF: begin
          state <= S_STORE;
        end
        S_STORE: begin
          if (aux_done) begin
            new_re <= u_re;
            new_im <= u_im;
            if (!refit && held != '0) begin
              list_index <= '0;
              strongest <= '0;
              after_max <= M_FLOOR;
              state <= S_STRONGEST;
            end else begin
              state <= S_ROUND;
            end
          end
        end
        S_STRONGEST: begin
          list_index <= list_next;
          if (list_next >= held) begin
            state <= S_STRONGEST_LAST;
          end
        end
        S_STRONGEST_LAST: begin
          state <= (after_max == M_FINISH) ? S_THRESH : S_ROUND;
        end
        S_ROUND: begin
          if (!keep_path) begin
            state <= S_THRESH;
          end else begin
            logic any_moved;
            for (int k = 0; k < PATHS; k++) begin
              if (write_slot == PIDX_W'(k)) begin
                tau[k] <= new_tau;
              end
            end
            any_moved = refit ? (moved || far_move) : 1'b0;
            if (!refit) begin
              held    <= held + 1'b1;
              round   <= '0;
              moved   <= 1'b0;
              current <= '0;
              refit   <= 1'b1;
              state   <= S_NEXT;
            end else if (current + 1'b1 < held) begin
              moved   <= any_moved;
              current <= current + 1'b1;
              state   <= S_NEXT;
            end else if (any_moved && round != 4'(ROUNDS - 1)) begin
              moved   <= 1'b0;
              round   <= round + 1'b1;
              current <= '0;
              state   <= S_NEXT;
            end else if (held == NO_PATH) begin
              list_index <= '0;
              strongest <= '0;
              after_max <= M_FINISH;
              state <= S_STRONGEST;
            end else begin
              scan_group <= '0;
              best_power <= '0;
              scan_best <= PT_W'(SCAN_FIRST);
              refit <= 1'b0;
              group_mask <= '1;
              for (int s = 0; s < SLOTS; s++) begin
                point[s] <= PT_W'(SCAN_FIRST + 4 * s);
              end
              state <= S_SCAN;
            end
          end
        end
        S_NEXT: begin
          // Start a local fit with three fresh points; the re-estimations are counted
          minus_slot <= SLOT_IW'(0);
          centre_slot <= SLOT_IW'(1);
          plus_slot <= SLOT_IW'(2);
          group_mask <= SLOTS'(3'b111);
          moves <= '0;
          if (!refit) begin
            point[0] <= fm - 1'b1;
            point[1] <= fm;
            point[2] <= fm + 1'b1;
            state <= S_LOCAL;
          end else if (refits == ($clog2(REFITS + 1))'(REFITS)) begin
            list_index <= '0;
            strongest <= '0;
            after_max <= M_FINISH;
            state <= S_STRONGEST;
          end else begin
            logic [PT_W-1:0] centre;
            centre = (round_start < FM_LOW) ? FM_LOW : (round_start > FM_HIGH) ? FM_HIGH :
                round_start;
            refits <= refits + 1'b1;
            fm <= centre;
            point[0] <= centre - 1'b1;
            point[1] <= centre;
            point[2] <= centre + 1'b1;
            state <= S_LOCAL;
          end
        end
        S_THRESH: begin
          state <= S_THRESH_WAIT;
        end
        S_THRESH_WAIT: begin
          if (aux_done) begin
            strongest <= POW_W'(aux_p_re);
            list_index <= '0;
            found <= 1'b0;
            state <= S_SELECT;
          end
        end
        S_SELECT: begin
          list_index <= list_next;
          if (list_next >= held) begin
            state <= S_SELECT_LAST;
          end
        end
        S_SELECT_LAST: begin
          done  <= 1'b1;
          state <= S_IDLE;
        end
        default: state <= S_IDLE;
      endcase

      // Compare the power read in the cycle before
      if (list_back && (state == S_STRONGEST || state == S_STRONGEST_LAST)) begin
        if (above(back_power, strongest)) begin
          strongest <= back_power;
        end
      end
      if (list_back && selecting) begin
        if (!above(strongest, back_power >> 3) && (!found || tau_read < first_tau)) begin
          first_tau <= tau_read;
          found <= 1'b1;
        end
      end

      // Form the parabola terms in halves, a carry a cycle, under a flag off the state decode.
      // side holds p+ + p-, then 2 p0 - p- - p+ (den), then den normalized for the divide.
      if (spread[0]) begin
        {side_carry, side[SPLIT-1:0]} <= (SPLIT + 1)'(plus_wide[SPLIT-1:0]) +
            (SPLIT + 1)'(minus_wide[SPLIT-1:0]);
        {num_carry, num[SPLIT-1:0]} <= (SPLIT + 1)'(plus_wide[SPLIT-1:0]) +
            {1'b0, ~minus_wide[SPLIT-1:0]} + 1'b1;
      end
      if (spread[1]) begin
        side[DEN_W-1:SPLIT] <= plus_wide[DEN_W-1:SPLIT] + minus_wide[DEN_W-1:SPLIT] +
            (DEN_W - SPLIT)'(side_carry);
        num[DEN_W-1:SPLIT] <= plus_wide[DEN_W-1:SPLIT] + ~minus_wide[DEN_W-1:SPLIT] +
            (DEN_W - SPLIT)'(num_carry);
        {den_carry, side[SPLIT-1:0]} <= (SPLIT + 1)'(twice_wide[SPLIT-1:0]) +
            {1'b0, ~side[SPLIT-1:0]} + 1'b1;
      end
      if (spread[2]) begin
        side[DEN_W-1:SPLIT] <= twice_wide[DEN_W-1:SPLIT] + ~side[DEN_W-1:SPLIT] +
            (DEN_W - SPLIT)'(den_carry);
      end
    end
  end

endmodule
