// Refinement residual evaluation

module swr_refine_eval
  import swr_pkg::*;
#(
    parameter  int unsigned PATHS    = 5,
    parameter  int unsigned SLOTS    = 3,
    localparam int unsigned SMP_W    = CIR_W,
    localparam int unsigned TAU_W    = 14,
    localparam int unsigned PT_W     = 7,
    localparam int unsigned POW_W    = 36,
    localparam int unsigned PROD_W   = 37,
    localparam int unsigned PIDX_W   = $clog2(PATHS + 1),
    localparam int unsigned SLOT_IW  = $clog2(SLOTS),
    localparam int unsigned FINE_W   = 2 * SMP_W,
    localparam int unsigned PWORD_AW = 7,
    localparam int unsigned PWORD_W  = 64,
    localparam int unsigned LIST_AW  = 5,
    localparam int unsigned LIST_W   = 2 * SMP_W
) (
    input logic clk,
    input logic rst_n,
    input logic abort,

    // Group request: points, the slots to evaluate and the path left out
    input  logic                                start,
    input  logic        [  SLOTS-1:0][PT_W-1:0] point,
    input  logic        [  SLOTS-1:0]           mask,
    input  logic        [ PIDX_W-1:0]           exclude,
    output logic                                done,
    input  logic        [SLOT_IW-1:0]           pick,
    output logic signed [  SMP_W-1:0]           e_re,
    output logic signed [  SMP_W-1:0]           e_im,
    output logic                                landed,
    output logic        [SLOT_IW-1:0]           landed_slot,
    output logic        [  POW_W-1:0]           landed_power,

    // Single real-by-complex product for the fit engine
    input  logic                     aux_start,
    input  logic signed [ SMP_W-1:0] aux_a_re,
    input  logic signed [ SMP_W-1:0] aux_a_im,
    input  logic signed [ SMP_W-1:0] aux_b_re,
    output logic                     aux_done,
    output logic signed [PROD_W-1:0] aux_p_re,
    output logic signed [PROD_W-1:0] aux_p_im,

    // Path list positions, and coefficients read a cycle ahead
    input  logic [ PIDX_W-1:0] held,
    output logic [ PIDX_W-1:0] tau_index,
    input  logic [  TAU_W-1:0] tau_value,
    output logic               list_rd,
    output logic [LIST_AW-1:0] list_addr,
    input  logic [ LIST_W-1:0] list_data,
    input  logic [  MAP_W-1:0] map,

    // Fine response and pulse table reads, data in the next cycle
    output logic                fine_rd,
    output logic [    PT_W-1:0] fine_addr,
    input  logic [  FINE_W-1:0] fine_data,
    output logic                pulse_rd,
    output logic [PWORD_AW-1:0] pulse_addr,
    input  logic [ PWORD_W-1:0] pulse_data,

    swr_cmul_if.user cmul
);

  localparam int unsigned ACC_W = 38;
  localparam int unsigned ACC_LOW_W = ACC_W / 2;
  localparam int unsigned ACC_HIGH_W = ACC_W - ACC_LOW_W;
  localparam int unsigned PULSE_W = 16;
  localparam int unsigned TABLE_LEN = 64;
  localparam int unsigned NEXT_W = PT_W - 1;
  localparam int unsigned ROUND_SHIFT = 14;
  localparam int unsigned MODEL_W = ACC_W - ROUND_SHIFT;
  localparam int unsigned MUL_LATENCY = 3;
  localparam logic signed [ACC_W-1:0] ROUND_BIAS = ACC_W'((1 << ROUND_SHIFT) - 1 - (1 << (ROUND_SHIFT - 1)));
  localparam logic signed [SMP_W-1:0] E_MAX = SMP_W'((1 << (SMP_W - 1)) - 1);

  typedef enum logic [1:0] {
    K_TERM  = 2'd0,
    K_POWER = 2'd1,
    K_AUX   = 2'd2
  } kind_e;

  typedef enum logic [2:0] {
    S_IDLE,
    S_WALK,
    S_TAIL,
    S_POWERS,
    S_DRAIN
  } state_e;

  typedef enum logic {
    P_LOW,
    P_HIGH
  } phase_e;

  state_e state;
  phase_e phase;
  logic [SLOTS-1:0] chosen;
  logic [SLOTS-1:0] todo;
  logic [SLOT_IW-1:0] slot;
  logic [PIDX_W-1:0] path;
  logic [PIDX_W-1:0] skip;
  logic slot_start;

  function automatic logic [PT_W-1:0] point_at(logic [SLOT_IW-1:0] index);
    point_at = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (index == SLOT_IW'(s)) begin
        point_at = point[s];
      end
    end
  endfunction

  // Lowest slot still to do
  function automatic logic [SLOT_IW-1:0] lowest(logic [SLOTS-1:0] bits);
    lowest = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (bits[s]) begin
        lowest = SLOT_IW'(s);
      end
    end
  endfunction

  // Table index of one path at a point, and which coefficient goes first
  typedef struct packed {
    logic [PT_W-1:0] index;
    logic swap;
  } pair_t;

  function automatic pair_t locate(logic [PT_W-1:0] f, logic [TAU_W-1:0] position);
    pair_t pair;
    logic [PT_W-1:0] whole;
    whole = position[TAU_W-1-:PT_W];
    pair.swap = 1'b0;
    if ({f, 7'b0} < position) begin
      pair.index = whole - f;
    end else if (position[TAU_W-PT_W-1:0] == '0) begin
      pair.index = f - whole;
    end else begin
      pair.index = f - whole - 1'b1;
      pair.swap  = 1'b1;
    end
    return pair;
  endfunction

  function automatic logic signed [SMP_W-1:0] lane(logic [PWORD_W-1:0] word, logic [1:0] which,
                                                   logic zero);
    logic [PULSE_W-1:0] value;
    value = word[PULSE_W*which+:PULSE_W];
    return zero ? '0 : SMP_W'($signed(value));
  endfunction

  // Next path after p, stepping over the one left out
  logic [PIDX_W-1:0] first_path;
  logic [PIDX_W-1:0] next_path;
  logic path_ok;
  logic last_path;
  logic [SLOTS-1:0] todo_next;

  assign first_path = (skip == '0) ? PIDX_W'(1) : '0;
  assign next_path = (path + 1'b1 == skip) ? path + 2'd2 : path + 1'b1;
  assign path_ok = path < held;
  assign last_path = next_path >= held;
  assign todo_next = todo & ~(SLOTS'(1) << slot);

  // First read of a pair: P[i]
  pair_t pair_now;
  logic [PT_W-1:0] low_index;
  logic low_swap;
  logic [SLOT_IW-1:0] low_slot;
  logic [PIDX_W-1:0] low_path;
  logic walk_low;
  logic walk_high;

  assign tau_index = path;

  // These reads use always_comb because the functions read module arrays that are not
  // their arguments, and an assign would not wake when those arrays change.
  always_comb pair_now = locate(point_at(slot), tau_value);
  assign walk_low  = (state == S_WALK) && (phase == P_LOW) && path_ok;
  assign walk_high = (state == S_WALK) && (phase == P_HIGH);

  // Second read of a pair: P[i + 1], with P[64] and beyond taken as zero
  logic [NEXT_W-1:0] high_index;
  logic high_pending;
  logic [1:0] high_lane;
  logic high_zero;
  logic [SLOT_IW-1:0] high_slot;

  assign high_index = low_index[NEXT_W-1:0] + 1'b1;

  assign pulse_rd   = walk_low || walk_high;
  assign pulse_addr = walk_low ? {map, pair_now.index[5:2]} : {map, high_index[5:2]};

  // Read each product's coefficient with its table word, c0 of the pair (u,
  // or v when swapped) with P[i] and then c1 with P[i + 1]
  logic second_now;
  logic second_high;

  assign second_now = pair_now.swap;
  assign second_high = !low_swap;
  assign list_rd = walk_low || walk_high;
  assign list_addr = walk_low ? {path, 1'b0, second_now} : {low_path, 1'b0, second_high};

  always_ff @(posedge clk) begin
    if (walk_low) begin
      low_index <= pair_now.index;
      low_swap  <= pair_now.swap;
      low_slot  <= slot;
      low_path  <= path;
    end
    if (walk_high) begin
      high_lane <= high_index[1:0];
      high_zero <= low_index >= PT_W'(TABLE_LEN - 1);
      high_slot <= low_slot;
    end
  end

  // Read the stored response of a slot on its first walk cycle
  logic read_pending;
  logic [SLOT_IW-1:0] read_slot;

  assign fine_rd = (state == S_WALK) && slot_start;
  always_comb fine_addr = point_at(slot);

  // Residual of every slot, clamped
  function automatic logic signed [SMP_W-1:0] residual(logic signed [ACC_W-1:0] sum);
    logic signed [MODEL_W-1:0] value;
    value = MODEL_W'(sum >>> ROUND_SHIFT);
    if (value > MODEL_W'(E_MAX)) begin
      return E_MAX;
    end else if (value < -MODEL_W'(E_MAX)) begin
      return -E_MAX;
    end
    return SMP_W'(value);
  endfunction

  logic signed [SLOTS-1:0][ACC_W-1:0] acc_re;
  logic signed [SLOTS-1:0][ACC_W-1:0] acc_im;

  function automatic logic signed [2*ACC_W-1:0] acc_at(logic [SLOT_IW-1:0] index);
    acc_at = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (index == SLOT_IW'(s)) begin
        acc_at = {acc_re[s], acc_im[s]};
      end
    end
  endfunction

  // One residual read serves the power products and, outside them, the slot
  // that the fit picks
  logic [SLOT_IW-1:0] read_index;
  logic signed [2*ACC_W-1:0] picked;

  always_comb picked = acc_at(read_index);
  assign e_re = residual(picked[2*ACC_W-1-:ACC_W]);
  assign e_im = residual(picked[ACC_W-1:0]);

  // Choose what the multiplier takes this cycle
  logic issue;
  kind_e issue_kind;
  logic [SLOT_IW-1:0] issue_slot;
  logic signed [SMP_W-1:0] issue_a_re;
  logic signed [SMP_W-1:0] issue_a_im;
  logic signed [SMP_W-1:0] issue_b_re;
  logic signed [SMP_W-1:0] issue_b_im;
  logic [SLOT_IW-1:0] power_slot;
  logic [1:0] term_lane;
  logic term_zero;
  logic signed [2*SMP_W-1:0] coef;
  logic signed [SMP_W-1:0] pulse_value;

  assign power_slot = lowest(todo);
  assign read_index = (state == S_POWERS) ? power_slot : pick;

  // The low product of a pair goes in its second walk cycle, the high one a cycle later
  assign term_lane = walk_high ? low_index[1:0] : high_lane;
  assign term_zero = walk_high ? (low_index >= PT_W'(TABLE_LEN)) : high_zero;
  assign coef = list_data;
  assign pulse_value = lane(pulse_data, term_lane, term_zero);

  always_comb begin
    issue = 1'b0;
    issue_kind = K_TERM;
    issue_slot = walk_high ? low_slot : high_slot;
    issue_a_re = coef[2*SMP_W-1-:SMP_W];
    issue_a_im = coef[SMP_W-1:0];
    issue_b_re = pulse_value;
    issue_b_im = '0;
    if (aux_start) begin
      issue = 1'b1;
      issue_kind = K_AUX;
      issue_a_re = aux_a_re;
      issue_a_im = aux_a_im;
      issue_b_re = aux_b_re;
    end else if (walk_high || high_pending) begin
      issue = 1'b1;
    end else if (state == S_POWERS) begin
      issue = 1'b1;
      issue_kind = K_POWER;
      issue_slot = power_slot;
      issue_a_re = e_re;
      issue_a_im = e_im;
      issue_b_re = e_re;
      issue_b_im = -e_im;
    end
  end

  assign cmul.in_valid = issue;
  assign cmul.a_re = issue_a_re;
  assign cmul.a_im = issue_a_im;
  assign cmul.b_re = issue_b_re;
  assign cmul.b_im = issue_b_im;

  // Carry each product's destination beside the multiplier
  logic [MUL_LATENCY-1:0] tag_valid;
  kind_e tag_kind[MUL_LATENCY];
  logic [SLOT_IW-1:0] tag_slot[MUL_LATENCY];
  logic back;
  logic in_flight;
  logic [SLOT_IW-1:0] back_slot;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      tag_valid <= '0;
    end else begin
      tag_valid <= {tag_valid[MUL_LATENCY-2:0], issue};
    end
    tag_kind[0] <= issue_kind;
    tag_slot[0] <= issue_slot;
    for (int i = 1; i < MUL_LATENCY; i++) begin
      tag_kind[i] <= tag_kind[i-1];
      tag_slot[i] <= tag_slot[i-1];
    end
  end

  // Decode the slot of a returning term a cycle early, so that every
  // accumulator's enable starts at its own flop
  logic [SLOTS-1:0] term_hit;

  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      term_hit[s] <= tag_kind[MUL_LATENCY-2] == K_TERM && tag_slot[MUL_LATENCY-2] == SLOT_IW'(s);
    end
  end

  assign back = cmul.out_valid;
  assign in_flight = |tag_valid;
  assign back_slot = tag_slot[MUL_LATENCY-1];
  assign landed = back && tag_kind[MUL_LATENCY-1] == K_POWER;
  assign landed_slot = back_slot;
  assign landed_power = POW_W'(cmul.p_re);
  assign aux_done = back && tag_kind[MUL_LATENCY-1] == K_AUX;
  assign aux_p_re = cmul.p_re;
  assign aux_p_im = cmul.p_im;

  // Preload each slot with its stored sample, then take the terms off. One
  // subtractor a slot keeps the slot select off the carry path, and each
  // subtraction is split into halves: the high half takes the low half's
  // borrow a cycle later. A slot is read at least two cycles after its last
  // term, when no borrow is left.
  logic [SLOTS-1:0] borrow_re;
  logic [SLOTS-1:0] borrow_im;
  logic signed [ACC_W-1:0] term_re;
  logic signed [ACC_W-1:0] term_im;

  assign term_re = ACC_W'(cmul.p_re);
  assign term_im = ACC_W'(cmul.p_im);

  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      logic preload;
      logic take;
      logic [ACC_HIGH_W-1:0] high_re;
      logic [ACC_HIGH_W-1:0] high_im;
      preload = read_pending && read_slot == SLOT_IW'(s);
      take = back && term_hit[s] && !preload;
      high_re = take ? term_re[ACC_W-1:ACC_LOW_W] : '0;
      high_im = take ? term_im[ACC_W-1:ACC_LOW_W] : '0;
      if (preload) begin
        acc_re[s] <= (ACC_W'($signed(fine_data[FINE_W-1-:SMP_W])) <<< ROUND_SHIFT) + ROUND_BIAS;
        acc_im[s] <= (ACC_W'($signed(fine_data[SMP_W-1:0])) <<< ROUND_SHIFT) + ROUND_BIAS;
      end
      if (take || borrow_re[s]) begin
        acc_re[s][ACC_W-1:ACC_LOW_W] <= acc_re[s][ACC_W-1:ACC_LOW_W] - high_re -
            ACC_HIGH_W'(borrow_re[s]);
      end
      if (take || borrow_im[s]) begin
        acc_im[s][ACC_W-1:ACC_LOW_W] <= acc_im[s][ACC_W-1:ACC_LOW_W] - high_im -
            ACC_HIGH_W'(borrow_im[s]);
      end
      borrow_re[s] <= 1'b0;
      borrow_im[s] <= 1'b0;
      if (take) begin
        {borrow_re[s], acc_re[s][ACC_LOW_W-1:0]} <= {1'b0, acc_re[s][ACC_LOW_W-1:0]} -
            {1'b0, term_re[ACC_LOW_W-1:0]};
        {borrow_im[s], acc_im[s][ACC_LOW_W-1:0]} <= {1'b0, acc_im[s][ACC_LOW_W-1:0]} -
            {1'b0, term_im[ACC_LOW_W-1:0]};
      end
    end
  end

  // Sequence one group
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      state <= S_IDLE;
      done <= 1'b0;
      read_pending <= 1'b0;
      high_pending <= 1'b0;
    end else begin
      done <= 1'b0;
      read_pending <= fine_rd;
      read_slot <= slot;
      high_pending <= walk_high;
      unique case (state)
        S_IDLE: begin
          if (start) begin
            chosen <= mask;
            todo <= mask;
            slot <= lowest(mask);
            skip <= exclude;
            path <= (exclude == '0) ? PIDX_W'(1) : '0;
            phase <= P_LOW;
            slot_start <= 1'b1;
            state <= S_WALK;
          end
        end
        S_WALK: begin
          logic next_slot;
          next_slot = 1'b0;
          if (phase == P_LOW) begin
            slot_start <= 1'b0;
            if (path_ok) begin
              phase <= P_HIGH;
            end else begin
              next_slot = 1'b1;
            end
          end else if (last_path) begin
            next_slot = 1'b1;
          end else begin
            path  <= next_path;
            phase <= P_LOW;
          end
          if (next_slot) begin
            todo <= todo_next;
            slot <= lowest(todo_next);
            path <= first_path;
            phase <= P_LOW;
            slot_start <= 1'b1;
            if (todo_next == '0) begin
              state <= S_TAIL;
            end
          end
        end
        S_TAIL: begin
          if (!in_flight && !high_pending && !read_pending) begin
            todo  <= chosen;
            state <= S_POWERS;
          end
        end
        S_POWERS: begin
          todo <= todo & ~(SLOTS'(1) << power_slot);
          if ((todo & ~(SLOTS'(1) << power_slot)) == '0) begin
            state <= S_DRAIN;
          end
        end
        S_DRAIN: begin
          if (!in_flight) begin
            done  <= 1'b1;
            state <= S_IDLE;
          end
        end
        default: state <= S_IDLE;
      endcase
    end
  end

endmodule
