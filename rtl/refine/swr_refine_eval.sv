// Refinement residual evaluation

module swr_refine_eval
  import swr_pkg::*;
#(
    parameter  int unsigned PATHS    = 5,
    parameter  int unsigned SLOTS    = 4,
    localparam int unsigned SMP_W    = CIR_W,
    localparam int unsigned TAU_W    = 14,
    localparam int unsigned PT_W     = 7,
    localparam int unsigned POW_W    = 36,
    localparam int unsigned PROD_W   = 37,
    localparam int unsigned PIDX_W   = $clog2(PATHS + 1),
    localparam int unsigned SLOT_IW  = $clog2(SLOTS),
    localparam int unsigned SLOT_CW  = $clog2(SLOTS + 1),
    localparam int unsigned FINE_W   = 2 * SMP_W,
    localparam int unsigned PWORD_AW = 8,
    localparam int unsigned PWORD_W  = 64
) (
    input logic clk,
    input logic rst_n,
    input logic abort,

    // Group request: points, count and the path left out (PATHS for none)
    input  logic                                 start,
    input  logic        [  SLOTS-1:0][ PT_W-1:0] point,
    input  logic        [SLOT_CW-1:0]            count,
    input  logic        [ PIDX_W-1:0]            exclude,
    output logic                                 done,
    output logic signed [  SLOTS-1:0][SMP_W-1:0] e_re,
    output logic signed [  SLOTS-1:0][SMP_W-1:0] e_im,
    output logic        [  SLOTS-1:0][POW_W-1:0] power,

    // Single product for the fit engine
    input  logic                     aux_start,
    input  logic signed [ SMP_W-1:0] aux_a_re,
    input  logic signed [ SMP_W-1:0] aux_a_im,
    input  logic signed [ SMP_W-1:0] aux_b_re,
    input  logic signed [ SMP_W-1:0] aux_b_im,
    output logic                     aux_done,
    output logic signed [PROD_W-1:0] aux_p_re,
    output logic signed [PROD_W-1:0] aux_p_im,

    // Path list
    input logic        [PIDX_W-1:0]            held,
    input logic        [ PATHS-1:0][TAU_W-1:0] tau,
    input logic signed [ PATHS-1:0][SMP_W-1:0] u_re,
    input logic signed [ PATHS-1:0][SMP_W-1:0] u_im,
    input logic signed [ PATHS-1:0][SMP_W-1:0] v_re,
    input logic signed [ PATHS-1:0][SMP_W-1:0] v_im,
    input logic        [ MAP_W-1:0]            map,

    // Fine response and pulse table reads, data in the next cycle
    output logic                fine_rd,
    output logic [    PT_W-1:0] fine_addr,
    input  logic [  FINE_W-1:0] fine_data,
    output logic                pulse_rd,
    output logic [PWORD_AW-1:0] pulse_addr,
    input  logic [ PWORD_W-1:0] pulse_data,

    swr_cmul_if.user cmul
);

  localparam int unsigned ACC_W = 40;
  localparam int unsigned PULSE_W = 16;
  localparam int unsigned TABLE_LEN = 64;
  localparam int unsigned ROUND_SHIFT = 14;
  localparam int unsigned WIDE_W = ACC_W - ROUND_SHIFT + 2;
  localparam logic signed [SMP_W-1:0] E_MAX = SMP_W'((1 << (SMP_W - 1)) - 1);
  localparam int unsigned QTAG_W = 2 + SLOT_IW;

  typedef enum logic [1:0] {
    K_TERM  = 2'd0,
    K_POWER = 2'd1,
    K_AUX   = 2'd2
  } kind_e;

  typedef enum logic [2:0] {
    S_IDLE,
    S_READ,
    S_TERMS,
    S_DRAIN_TERMS,
    S_RESIDUAL,
    S_POWERS,
    S_DRAIN
  } state_e;

  state_e state;
  logic [SLOT_CW-1:0] slots;
  logic [PIDX_W-1:0] skip;
  logic [SLOT_CW-1:0] read_slot;
  logic read_pending;
  logic [SLOT_IW-1:0] read_pending_slot;
  logic [SLOT_CW-1:0] term_slot;
  logic [PIDX_W-1:0] term_path;
  logic [SLOT_CW-1:0] power_slot;

  logic signed [SLOTS-1:0][SMP_W-1:0] r_re;
  logic signed [SLOTS-1:0][SMP_W-1:0] r_im;
  logic signed [SLOTS-1:0][ACC_W-1:0] acc_re;
  logic signed [SLOTS-1:0][ACC_W-1:0] acc_im;

  // Issue and return bookkeeping
  logic issue;
  kind_e issue_kind;
  logic [SLOT_IW-1:0] issue_slot;
  logic signed [SMP_W-1:0] issue_a_re;
  logic signed [SMP_W-1:0] issue_a_im;
  logic signed [SMP_W-1:0] issue_b_re;
  logic signed [SMP_W-1:0] issue_b_im;
  /* verilator lint_off UNUSEDSIGNAL */  // three products in flight at most, never full
  logic tag_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic tag_out_valid;
  logic [QTAG_W-1:0] tag_out;
  logic [$clog2(9)-1:0] tag_level;
  kind_e back_kind;
  logic [SLOT_IW-1:0] back_slot;
  logic back;

  // Locate one path's pulse pair for a point
  typedef struct packed {
    logic [PWORD_AW-1:0] addr;
    logic upper;
    logic zero;
    logic swap;
  } pair_t;

  function automatic pair_t locate(logic [PT_W-1:0] f, logic [TAU_W-1:0] position,
                                   logic [MAP_W-1:0] table_map);
    pair_t pair;
    logic [PT_W-1:0] whole;
    logic [PT_W-1:0] offset;
    whole = position[TAU_W-1-:PT_W];
    pair.swap = 1'b0;
    if ({f, 7'b0} < position) begin
      offset = whole - f;
    end else if (position[TAU_W-PT_W-1:0] == '0) begin
      offset = f - whole;
    end else begin
      offset = f - whole - 1'b1;
      pair.swap = 1'b1;
    end
    pair.zero  = (offset >= PT_W'(TABLE_LEN));
    pair.upper = offset[0];
    pair.addr  = {table_map, offset[5:1]};
    return pair;
  endfunction

  // Step through slots and paths, two multiplier cycles per pair
  pair_t pair_now;
  logic pair_upper_q;
  logic pair_zero_q;
  logic signed [SMP_W-1:0] c0_re_q;
  logic signed [SMP_W-1:0] c0_im_q;
  logic signed [SMP_W-1:0] c1_re_q;
  logic signed [SMP_W-1:0] c1_im_q;
  logic [SLOT_IW-1:0] pair_slot_q;
  logic low_pending;
  logic high_pending;
  logic path_ok;
  logic walk_end;
  logic [31:0] entry;
  logic signed [PULSE_W-1:0] pulse_low;
  logic signed [PULSE_W-1:0] pulse_high;

  assign pair_now = locate(point[SLOT_IW'(term_slot)], tau[term_path], map);
  assign path_ok = (term_path < held) && (term_path != skip);
  assign walk_end = (SLOT_CW'(term_path) + 1'b1 >= SLOT_CW'(held) || held == '0) &&
      (term_slot + 1'b1 >= slots);
  assign entry = pair_upper_q ? pulse_data[63:32] : pulse_data[31:0];
  assign pulse_low = pair_zero_q ? '0 : $signed(entry[15:0]);
  assign pulse_high = pair_zero_q ? '0 : $signed(entry[31:16]);

  assign pulse_rd = (state == S_TERMS) && !low_pending && path_ok;
  assign pulse_addr = pair_now.addr;

  // Read the stored response of each slot
  assign fine_rd = (state == S_READ) && (read_slot < slots);
  assign fine_addr = point[SLOT_IW'(read_slot)];

  always_ff @(posedge clk) begin
    if (read_pending) begin
      r_re[read_pending_slot] <= $signed(fine_data[FINE_W-1-:SMP_W]);
      r_im[read_pending_slot] <= $signed(fine_data[SMP_W-1:0]);
    end
  end

  // Choose what the multiplier takes this cycle
  logic signed [SMP_W-1:0] e_now_re;
  logic signed [SMP_W-1:0] e_now_im;

  assign e_now_re = e_re[SLOT_IW'(power_slot)];
  assign e_now_im = e_im[SLOT_IW'(power_slot)];

  always_comb begin
    issue = 1'b0;
    issue_kind = K_TERM;
    issue_slot = pair_slot_q;
    issue_a_re = '0;
    issue_a_im = '0;
    issue_b_re = '0;
    issue_b_im = '0;
    if (aux_start) begin
      issue = 1'b1;
      issue_kind = K_AUX;
      issue_a_re = aux_a_re;
      issue_a_im = aux_a_im;
      issue_b_re = aux_b_re;
      issue_b_im = aux_b_im;
    end else if ((state == S_TERMS || state == S_DRAIN_TERMS) && low_pending) begin
      issue = 1'b1;
      issue_a_re = c0_re_q;
      issue_a_im = c0_im_q;
      issue_b_re = SMP_W'(pulse_low);
    end else if ((state == S_TERMS || state == S_DRAIN_TERMS) && high_pending) begin
      issue = 1'b1;
      issue_a_re = c1_re_q;
      issue_a_im = c1_im_q;
      issue_b_re = SMP_W'(pulse_high);
    end else if (state == S_POWERS && power_slot < slots) begin
      issue = 1'b1;
      issue_kind = K_POWER;
      issue_slot = SLOT_IW'(power_slot);
      issue_a_re = e_now_re;
      issue_a_im = e_now_im;
      issue_b_re = e_now_re;
      issue_b_im = -e_now_im;
    end
  end

  assign cmul.in_valid = issue;
  assign cmul.a_re = issue_a_re;
  assign cmul.a_im = issue_a_im;
  assign cmul.b_re = issue_b_re;
  assign cmul.b_im = issue_b_im;

  // Remember each product's destination until it returns
  swr_fifo #(
      .WIDTH(QTAG_W),
      .DEPTH(8)
  ) u_tags (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort),
      .in_valid (issue),
      .in_ready (tag_in_ready),
      .in_data  ({issue_kind, issue_slot}),
      .out_valid(tag_out_valid),
      .out_ready(cmul.out_valid),
      .out_data (tag_out),
      .level    (tag_level)
  );

  assign back = cmul.out_valid && tag_out_valid;
  assign back_kind = kind_e'(tag_out[QTAG_W-1-:2]);
  assign back_slot = tag_out[SLOT_IW-1:0];

  // Accumulate terms and collect powers
  always_ff @(posedge clk) begin
    if (state == S_READ && read_slot == '0) begin
      acc_re <= '0;
      acc_im <= '0;
    end else if (back && back_kind == K_TERM) begin
      acc_re[back_slot] <= acc_re[back_slot] + ACC_W'(cmul.p_re);
      acc_im[back_slot] <= acc_im[back_slot] + ACC_W'(cmul.p_im);
    end
    if (back && back_kind == K_POWER) begin
      power[back_slot] <= POW_W'(cmul.p_re);
    end
    if (back && back_kind == K_AUX) begin
      aux_p_re <= cmul.p_re;
      aux_p_im <= cmul.p_im;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      aux_done <= 1'b0;
    end else begin
      aux_done <= back && back_kind == K_AUX;
    end
  end

  // Form the residual of every slot
  function automatic logic signed [SMP_W-1:0] residual(logic signed [SMP_W-1:0] stored,
                                                       logic signed [ACC_W-1:0] sum);
    logic signed [WIDE_W-1:0] model;
    logic signed [WIDE_W-1:0] diff;
    model = WIDE_W'((sum + ACC_W'(1 << (ROUND_SHIFT - 1))) >>> ROUND_SHIFT);
    diff  = WIDE_W'(stored) - model;
    if (diff > WIDE_W'(E_MAX)) begin
      return E_MAX;
    end else if (diff < -WIDE_W'(E_MAX)) begin
      return -E_MAX;
    end
    return SMP_W'(diff);
  endfunction

  always_ff @(posedge clk) begin
    if (state == S_RESIDUAL) begin
      for (int s = 0; s < SLOTS; s++) begin
        e_re[s] <= residual(r_re[s], acc_re[s]);
        e_im[s] <= residual(r_im[s], acc_im[s]);
      end
    end
  end

  // Sequence one group
  always_ff @(posedge clk) begin
    if (state == S_TERMS && !low_pending && path_ok) begin
      pair_upper_q <= pair_now.upper;
      pair_zero_q <= pair_now.zero;
      pair_slot_q <= SLOT_IW'(term_slot);
      c0_re_q <= pair_now.swap ? v_re[term_path] : u_re[term_path];
      c0_im_q <= pair_now.swap ? v_im[term_path] : u_im[term_path];
      c1_re_q <= pair_now.swap ? u_re[term_path] : v_re[term_path];
      c1_im_q <= pair_now.swap ? u_im[term_path] : v_im[term_path];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      state <= S_IDLE;
      done <= 1'b0;
      read_pending <= 1'b0;
      low_pending <= 1'b0;
      high_pending <= 1'b0;
    end else begin
      done <= 1'b0;
      read_pending <= fine_rd;
      read_pending_slot <= SLOT_IW'(read_slot);
      unique case (state)
        S_IDLE: begin
          if (start) begin
            slots <= count;
            skip <= exclude;
            read_slot <= '0;
            state <= S_READ;
          end
        end
        S_READ: begin
          read_slot <= read_slot + 1'b1;
          if (read_slot >= slots) begin
            term_slot <= '0;
            term_path <= '0;
            state <= S_TERMS;
          end
        end
        S_TERMS: begin
          if (low_pending) begin
            low_pending  <= 1'b0;
            high_pending <= 1'b1;
          end else begin
            high_pending <= 1'b0;
            low_pending  <= path_ok;
            if (walk_end) begin
              state <= S_DRAIN_TERMS;
            end else if (SLOT_CW'(term_path) + 1'b1 >= SLOT_CW'(held)) begin
              term_path <= '0;
              term_slot <= term_slot + 1'b1;
            end else begin
              term_path <= term_path + 1'b1;
            end
          end
        end
        S_DRAIN_TERMS: begin
          if (low_pending) begin
            low_pending  <= 1'b0;
            high_pending <= 1'b1;
          end else begin
            high_pending <= 1'b0;
            if (!high_pending && tag_level == '0) begin
              state <= S_RESIDUAL;
            end
          end
        end
        S_RESIDUAL: begin
          power_slot <= '0;
          state <= S_POWERS;
        end
        S_POWERS: begin
          power_slot <= power_slot + 1'b1;
          if (power_slot + 1'b1 >= slots) begin
            state <= S_DRAIN;
          end
        end
        S_DRAIN: begin
          if (tag_level == '0) begin
            done  <= 1'b1;
            state <= S_IDLE;
          end
        end
        default: state <= S_IDLE;
      endcase
    end
  end

endmodule
