// Host registers and interrupts

module swr_host_regs
  import swr_pkg::*;
  import swr_cfg_pkg::*;
  import swr_reg_pkg::*;
#(
    parameter int unsigned NUM_CHAINS = 4,
    parameter int unsigned LOG2N_MAX = 11,
    parameter int unsigned NUM_SESSIONS = 256,
    parameter bit HAS_INIT = 1'b1,
    parameter bit HAS_AVG = 1'b1,
    parameter bit HAS_RING = 1'b1,
    parameter int unsigned CREDIT_W = 12,
    parameter int unsigned COUNT_W = 17
) (
    input logic clk,
    input logic rst_n,

    // Register access
    input  logic                   wr_en,
    input  reg_addr_t              wr_addr,
    input  logic      [DATA_W-1:0] wr_data,
    input  logic      [       3:0] wr_strb,
    output logic                   wr_err,
    input  logic                   rd_try,
    input  logic                   rd_en,
    input  reg_addr_t              rd_addr,
    output logic      [DATA_W-1:0] rd_data,
    output logic                   rd_err,
    output logic                   rd_wait,

    // Configuration and interrupt
    output core_cfg_t cfg,
    output logic      irq,

    // Block status
    input ts_t                   time_now,
    input epoch_t                time_epoch,
    input logic                  sweep_busy,
    input logic                  win_busy,
    input logic   [CREDIT_W-1:0] space,
    input logic   [ COUNT_W-1:0] reserved,
    input logic   [        15:0] res_held,

    // Counter events
    input tb_cnt_evt_t     tb_cnt_event,
    input ingest_cnt_evt_t ingest_cnt_event,
    input mtch_cnt_evt_t   match_cnt_event,
    input avg_cnt_evt_t    avg_cnt_event,

    // Record events
    input logic   acc_exchange,
    input integ_t acc_integrity,
    input logic   acc_summary,
    input logic   delivered,

    // Result FIFO
    input  logic [15:0] fifo_records,
    input  logic [ 2:0] fifo_word,
    input  logic        fifo_out_valid,
    input  logic [31:0] fifo_data,
    output logic        fifo_pop,

    // Ring writer
    output logic                  ring_enable,
    output logic [          63:0] ring_base,
    output logic [RING_IDX_W-1:0] ring_mask,
    output logic [RING_IDX_W-1:0] ring_rd_index,
    output logic [           3:0] ring_cache,
    output logic [           2:0] ring_prot,
    output logic                  ring_index_load,
    output logic [RING_IDX_W-1:0] ring_index_value,
    output logic                  ring_error_clear,
    input  logic [RING_IDX_W-1:0] ring_wr_index,
    input  logic                  ring_error,
    input  logic                  ring_idle,
    input  logic [           1:0] ring_bresp,
    input  logic                  ring_error_rsp,
    input  logic                  ring_stray,
    input  logic                  ring_idle_event
);

  // Plain read/write registers, one 32-bit word each
  localparam int unsigned P_CTRL = 0;
  localparam int unsigned P_IRQ_ENABLE = 1;
  localparam int unsigned P_COAL_COUNT = 2;
  localparam int unsigned P_COAL_TIME = 3;
  localparam int unsigned P_DROP_THRESH = 4;
  localparam int unsigned P_TB_INCR_FRAC = 5;
  localparam int unsigned P_TB_RATE_TRIM = 6;
  localparam int unsigned P_TB_LOAD_LO = 7;
  localparam int unsigned P_INGEST_CTRL = 8;
  localparam int unsigned P_CIR_TAIL = 9;
  localparam int unsigned P_DET_NOISE_K = 10;
  localparam int unsigned P_DET_PEAK_F = 11;
  localparam int unsigned P_DET_WINDOW = 12;
  localparam int unsigned P_DET_MIN_SNR = 13;
  localparam int unsigned P_REFINE_CTRL = 14;
  localparam int unsigned P_XCHG_TICK = 15;
  localparam int unsigned P_XCHG_TIMEOUT = 16;
  localparam int unsigned P_XCHG_REPORT = 17;
  localparam int unsigned P_AVG_TRIM = 18;
  localparam int unsigned P_AVG_RECIP = 19;
  localparam int unsigned P_RING_CTRL = 20;
  localparam int unsigned P_RING_BASE_LO = 21;
  localparam int unsigned P_RING_BASE_HI = 22;
  localparam int unsigned P_RING_RD_INDEX = 23;
  localparam int unsigned P_INTEG_CTRL = 24;
  localparam int unsigned P_INTEG_LEAD = 25;
  localparam int unsigned P_INTEG_SPREAD = 26;
  localparam int unsigned P_INTEG_PREPATH = 27;
  localparam int unsigned P_INTEG_PREPATH_K = 28;
  localparam int unsigned P_INTEG_RTT_FLOOR = 29;
  localparam int unsigned P_NUM = 30;

  // The RTT floor is checked only on initiator exchanges in the averaging unit
  localparam bit HAS_FLOOR = HAS_INIT && HAS_AVG;

  typedef logic [P_NUM-1:0][31:0] plain_words_t;
  typedef logic [P_NUM-1:0][ADDR_W-1:0] plain_addrs_t;

  function automatic plain_words_t plain_masks();
    plain_words_t masks = '0;
    masks[P_CTRL] = 32'h0000_0007;
    masks[P_IRQ_ENABLE] = 32'((1 << IRQ_CAUSES) - 1);
    masks[P_COAL_COUNT] = 32'h0000_00FF;
    masks[P_COAL_TIME] = 32'h00FF_FFFF;
    masks[P_DROP_THRESH] = 32'hFFFF_FFFF;
    masks[P_TB_INCR_FRAC] = 32'hFFFF_FFFF;
    masks[P_TB_RATE_TRIM] = 32'hFFFF_FFFF;
    masks[P_TB_LOAD_LO] = 32'hFFFF_FFFF;
    masks[P_INGEST_CTRL] = 32'h0000_FFFF;
    masks[P_CIR_TAIL] = 32'h000F_07FF;
    masks[P_DET_NOISE_K] = 32'h0000_FFFF;
    masks[P_DET_PEAK_F] = 32'h0000_FFFF;
    masks[P_DET_WINDOW] = 32'h07FF_07FF;
    masks[P_DET_MIN_SNR] = 32'h0000_00FF;
    masks[P_REFINE_CTRL] = 32'hFFFF_00FF;
    masks[P_XCHG_TICK] = 32'h000F_FFFF;
    masks[P_XCHG_TIMEOUT] = 32'h00FF_FFFF;
    masks[P_XCHG_REPORT] = 32'h00FF_FFFF;
    masks[P_AVG_TRIM] = 32'h0000_00FF;
    masks[P_AVG_RECIP] = 32'hFFFF_FFFF;
    masks[P_RING_CTRL] = 32'h0000_07F1;
    masks[P_RING_BASE_LO] = 32'hFFFF_FFFF;
    masks[P_RING_BASE_HI] = 32'hFFFF_FFFF;
    masks[P_RING_RD_INDEX] = 32'(RING_IDX_W'('1));
    masks[P_INTEG_CTRL] = HAS_FLOOR ? 32'h0000_000F : 32'h0000_0007;
    masks[P_INTEG_LEAD] = 32'(IDX_W'('1));
    masks[P_INTEG_SPREAD] = 32'(INTEG_SPREAD_W'('1));
    masks[P_INTEG_PREPATH] = (32'(IDX_W'('1)) << INTEG_PREPATH_GUARD_LSB) | 32'(IDX_W'('1));
    masks[P_INTEG_PREPATH_K] = 32'h0000_FFFF;
    masks[P_INTEG_RTT_FLOOR] = HAS_FLOOR ? 32'hFFFF_FFFF : 32'h0;
    return masks;
  endfunction

  function automatic plain_words_t plain_resets();
    plain_words_t values = '0;
    values[P_CTRL] = CTRL_RESET;
    values[P_COAL_COUNT] = 32'(COAL_COUNT_RESET);
    values[P_COAL_TIME] = 32'(COAL_TIME_RESET);
    values[P_DROP_THRESH] = DROP_THRESH_RESET;
    values[P_TB_INCR_FRAC] = TB_INCR_FRAC_RESET;
    values[P_INGEST_CTRL] = 32'(GAP_LIMIT_RESET);
    values[P_CIR_TAIL] = {12'd0, CIR_TAIL_LOG2_RESET, 5'd0, CIR_TAIL_START_RESET};
    values[P_DET_NOISE_K] = 32'(DET_NOISE_K_RESET);
    values[P_DET_PEAK_F] = 32'(DET_PEAK_F_RESET);
    values[P_DET_WINDOW] = {5'd0, DET_PRECURSOR_RESET, 5'd0, DET_WINDOW_RESET};
    values[P_DET_MIN_SNR] = 32'(DET_MIN_SNR_RESET);
    values[P_REFINE_CTRL] = {REFINE_PATH_THRESH_RESET, 8'd0, FIT_TOL_RESET};
    values[P_XCHG_TICK] = 32'(XCHG_TICK_RESET);
    values[P_XCHG_TIMEOUT] = 32'(XCHG_TIMEOUT_RESET);
    values[P_XCHG_REPORT] = 32'(REPORT_TIMEOUT_RESET);
    values[P_AVG_TRIM] = 32'(AVG_TRIM_RESET);
    values[P_AVG_RECIP] = CARRIER_RECIP_RESET;
    values[P_RING_CTRL] = 32'(RING_CACHE_RESET) << RING_CACHE_LSB;
    values[P_INTEG_CTRL] = 32'(INTEG_CTRL_RESET);
    values[P_INTEG_LEAD] = 32'(INTEG_LEAD_RESET);
    values[P_INTEG_SPREAD] = 32'(INTEG_SPREAD_RESET);
    values[P_INTEG_PREPATH] = (32'(INTEG_PREPATH_GUARD_RESET) << INTEG_PREPATH_GUARD_LSB) |
        32'(INTEG_PREPATH_SPAN_RESET);
    values[P_INTEG_PREPATH_K] = 32'(INTEG_PREPATH_K_RESET);
    values[P_INTEG_RTT_FLOOR] = INTEG_RTT_FLOOR_RESET;
    return values & plain_masks();
  endfunction

  // Registers that a unit or the ring writer uses in the first cycle after reset
  function automatic logic [P_NUM-1:0] plain_direct();
    logic [P_NUM-1:0] direct = '0;
    direct[P_CTRL] = 1'b1;
    direct[P_TB_RATE_TRIM] = 1'b1;
    direct[P_RING_CTRL] = 1'b1;
    direct[P_RING_RD_INDEX] = 1'b1;
    return direct;
  endfunction

  function automatic plain_addrs_t plain_addresses();
    plain_addrs_t addrs = '0;
    addrs[P_CTRL] = REG_CTRL;
    addrs[P_IRQ_ENABLE] = REG_IRQ_ENABLE;
    addrs[P_COAL_COUNT] = REG_COAL_COUNT;
    addrs[P_COAL_TIME] = REG_COAL_TIME;
    addrs[P_DROP_THRESH] = REG_DROP_THRESH;
    addrs[P_TB_INCR_FRAC] = REG_TB_INCR_FRAC;
    addrs[P_TB_RATE_TRIM] = REG_TB_RATE_TRIM;
    addrs[P_TB_LOAD_LO] = REG_TB_LOAD_LO;
    addrs[P_INGEST_CTRL] = REG_INGEST_CTRL;
    addrs[P_CIR_TAIL] = REG_CIR_TAIL;
    addrs[P_DET_NOISE_K] = REG_DET_NOISE_K;
    addrs[P_DET_PEAK_F] = REG_DET_PEAK_F;
    addrs[P_DET_WINDOW] = REG_DET_WINDOW;
    addrs[P_DET_MIN_SNR] = REG_DET_MIN_SNR;
    addrs[P_REFINE_CTRL] = REG_REFINE_CTRL;
    addrs[P_XCHG_TICK] = REG_XCHG_TICK;
    addrs[P_XCHG_TIMEOUT] = REG_XCHG_TIMEOUT;
    addrs[P_XCHG_REPORT] = REG_XCHG_REPORT_TIMEOUT;
    addrs[P_AVG_TRIM] = REG_AVG_TRIM;
    addrs[P_AVG_RECIP] = REG_AVG_CARRIER_RECIP;
    addrs[P_RING_CTRL] = REG_RING_CTRL;
    addrs[P_RING_BASE_LO] = REG_RING_BASE_LO;
    addrs[P_RING_BASE_HI] = REG_RING_BASE_HI;
    addrs[P_RING_RD_INDEX] = REG_RING_RD_INDEX;
    addrs[P_INTEG_CTRL] = REG_INTEG_CTRL;
    addrs[P_INTEG_LEAD] = REG_INTEG_LEAD;
    addrs[P_INTEG_SPREAD] = REG_INTEG_SPREAD;
    addrs[P_INTEG_PREPATH] = REG_INTEG_PREPATH;
    addrs[P_INTEG_PREPATH_K] = REG_INTEG_PREPATH_K;
    addrs[P_INTEG_RTT_FLOOR] = REG_INTEG_RTT_FLOOR;
    return addrs;
  endfunction

  // The ring registers are mapped only with the ring writer
  function automatic logic [P_NUM-1:0] plain_mapped();
    logic [P_NUM-1:0] mapped = '1;
    mapped[P_RING_CTRL] = HAS_RING;
    mapped[P_RING_BASE_LO] = HAS_RING;
    mapped[P_RING_BASE_HI] = HAS_RING;
    mapped[P_RING_RD_INDEX] = HAS_RING;
    return mapped;
  endfunction

  localparam plain_words_t PLAIN_MASK = plain_masks();
  localparam plain_words_t PLAIN_RESET = plain_resets();
  localparam logic [P_NUM-1:0] PLAIN_DIRECT = plain_direct();
  localparam plain_addrs_t PLAIN_ADDR = plain_addresses();
  localparam logic [P_NUM-1:0] PLAIN_MAPPED = plain_mapped();

  // Select one plain register by its address
  function automatic logic [P_NUM-1:0] plain_select(logic [ADDR_W-1:2] word);
    logic [P_NUM-1:0] select;
    for (int unsigned index = 0; index < P_NUM; index++) begin
      select[index] = PLAIN_MAPPED[index] && word == PLAIN_ADDR[index][ADDR_W-1:2];
    end
    return select;
  endfunction

  // Special write kinds
  typedef enum logic [3:0] {
    W_NONE,
    W_PLAIN,
    W_INCR_INT,
    W_PHASE_TRIM,
    W_LOAD_HI,
    W_IRQ_STATUS,
    W_RING_STATUS,
    W_RING_SIZE,
    W_RING_WR_INDEX
  } write_kind_e;

  localparam int unsigned COAL_PENDING_W = 8;
  localparam int unsigned COAL_TIMER_W = 24;

  logic [P_NUM-1:0][31:0] plain_q;
  logic [15:0] incr_int_n_q;
  logic [31:0] incr_frac_n_q;
  logic [31:0] phase_trim_n_q;
  logic phase_stb_q;
  logic [15:0] load_hi_n_q;
  logic load_stb_q;
  logic [4:0] ring_log2_q;
  logic [15:0] time_hi_q;
  epoch_t epoch_q;
  logic [IRQ_CAUSES-1:0] irq_status_q;
  logic sweep_q;
  logic [COAL_PENDING_W-1:0] coal_pending_q;
  logic [COAL_TIMER_W-1:0] coal_timer_q;

  logic [P_NUM-1:0] wsel;
  logic [P_NUM-1:0] rsel;
  write_kind_e write_kind;
  logic [31:0] byte_mask;
  logic [31:0] merged;
  logic ring_locked;
  logic [31:0] rd_plain;

  assign byte_mask = {{8{wr_strb[3]}}, {8{wr_strb[2]}}, {8{wr_strb[1]}}, {8{wr_strb[0]}}};
  assign wsel = plain_select(wr_addr[ADDR_W-1:2]);
  assign rsel = plain_select(rd_addr[ADDR_W-1:2]);
  assign ring_locked = ring_enable || !ring_idle;

  // Classify the write and refuse what the map forbids
  always_comb begin
    write_kind = W_NONE;
    wr_err = 1'b0;
    merged = wr_data;
    if (wsel != '0) begin
      write_kind = W_PLAIN;
      if ((wsel[P_RING_BASE_LO] || wsel[P_RING_BASE_HI]) && ring_locked) begin
        wr_err = 1'b1;
      end
    end else begin
      unique case (wr_addr)
        REG_TB_INCR_INT: begin
          write_kind = W_INCR_INT;
          wr_err = (wr_strb != 4'hF);
        end
        REG_TB_PHASE_TRIM: begin
          write_kind = W_PHASE_TRIM;
          wr_err = (wr_strb != 4'hF);
        end
        REG_TB_LOAD_HI: begin
          write_kind = W_LOAD_HI;
          wr_err = (wr_strb != 4'hF);
        end
        REG_IRQ_STATUS: write_kind = W_IRQ_STATUS;
        REG_RING_STATUS: begin
          write_kind = W_RING_STATUS;
          wr_err = !HAS_RING || (wr_data[RING_ERROR_BIT] && wr_strb[0] && !ring_idle);
        end
        REG_RING_SIZE: begin
          write_kind = W_RING_SIZE;
          merged = (32'(ring_log2_q) & ~byte_mask) | (wr_data & byte_mask);
          wr_err = !HAS_RING || ring_locked || merged[31:5] != '0 ||
              merged[4:0] < 5'(RING_LOG2_MIN) || merged[4:0] > 5'(RING_LOG2_MAX);
        end
        REG_RING_WR_INDEX: begin
          write_kind = W_RING_WR_INDEX;
          merged = (32'(ring_wr_index) & ~byte_mask) | (wr_data & byte_mask);
          wr_err = !HAS_RING || ring_locked;
        end
        default: wr_err = 1'b1;
      endcase
    end
    if (!wr_en || wr_err) begin
      write_kind = W_NONE;
    end
  end

  // Registered reset of the configuration bank. The reset port is untimed before layout, so a
  // register that it resets keeps an enable multiplexer on every bit. The bank's enables read this
  // copy instead, which lets synthesis gate their clocks. A bank register therefore takes its reset
  // value one edge after the rest of the block, and only fields that no unit reads in the first
  // cycle after reset are placed in the bank.
  logic bank_rst_n_q;

  always_ff @(posedge clk) begin
    bank_rst_n_q <= rst_n;
  end

  // Plain registers, one enable per byte, so that no old value is read back for a write
  /* verilator lint_off UNUSEDSIGNAL */  // AP-lite has no ring registers
  logic [P_NUM-1:0][3:0] plain_we;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    plain_we = '0;
    for (int unsigned index = 0; index < P_NUM; index++) begin
      for (int unsigned lane = 0; lane < 4; lane++) begin
        plain_we[index][lane] = write_kind == W_PLAIN && wsel[index] && wr_strb[lane];
      end
    end
  end

  for (genvar index = 0; index < P_NUM; index++) begin : g_plain
    if (!PLAIN_MAPPED[index] || PLAIN_MASK[index] == '0) begin : g_zero
      assign plain_q[index] = '0;

    end else if (PLAIN_DIRECT[index]) begin : g_direct
      // Stored inverted like the bank below
      logic [31:0] word_n_q;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          word_n_q <= ~PLAIN_RESET[index];
        end else if (index == P_RING_RD_INDEX && write_kind == W_RING_SIZE) begin
          word_n_q <= '1;
        end else begin
          for (int unsigned lane = 0; lane < 4; lane++) begin
            if (plain_we[index][lane]) begin
              word_n_q[lane*8+:8] <= ~(wr_data[lane*8+:8] & PLAIN_MASK[index][lane*8+:8]);
            end
          end
        end
      end

      assign plain_q[index] = ~word_n_q & PLAIN_MASK[index];

    end else begin : g_bank
      // Store the word inverted. The library's flop has only an inverted output, so the true
      // value then needs no inverter behind each bit.
      logic [31:0] word_n_q;

      always_ff @(posedge clk) begin
        if (!bank_rst_n_q) begin
          word_n_q <= ~PLAIN_RESET[index];
        end else begin
          for (int unsigned lane = 0; lane < 4; lane++) begin
            if (plain_we[index][lane]) begin
              word_n_q[lane*8+:8] <= ~(wr_data[lane*8+:8] & PLAIN_MASK[index][lane*8+:8]);
            end
          end
        end
      end

      assign plain_q[index] = ~word_n_q & PLAIN_MASK[index];
    end
  end

  // Time base commands, stored inverted like the bank
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      incr_int_n_q  <= ~TB_INCR_INT_RESET;
      incr_frac_n_q <= ~TB_INCR_FRAC_RESET;
      phase_stb_q   <= 1'b0;
      load_stb_q    <= 1'b0;
    end else begin
      phase_stb_q <= (write_kind == W_PHASE_TRIM);
      load_stb_q  <= (write_kind == W_LOAD_HI);
      if (write_kind == W_INCR_INT) begin
        incr_int_n_q  <= ~wr_data[15:0];
        incr_frac_n_q <= ~plain_q[P_TB_INCR_FRAC];
      end
    end
  end

  // Trim and load values count only with their strobes, so they sit in the bank
  always_ff @(posedge clk) begin
    if (!bank_rst_n_q) begin
      phase_trim_n_q <= '1;
      load_hi_n_q    <= '1;
    end else begin
      if (write_kind == W_PHASE_TRIM) begin
        phase_trim_n_q <= ~wr_data;
      end
      if (write_kind == W_LOAD_HI) begin
        load_hi_n_q <= ~wr_data[15:0];
      end
    end
  end

  logic [15:0] incr_int;
  logic [31:0] phase_trim;
  logic [15:0] load_hi;

  assign incr_int   = ~incr_int_n_q;
  assign phase_trim = ~phase_trim_n_q;
  assign load_hi    = ~load_hi_n_q;

  // Ring size and index commands
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_log2_q <= RING_LOG2_RESET;
      ring_mask   <= RING_IDX_W'((17'd1 << RING_LOG2_RESET) - 17'd1);
    end else if (write_kind == W_RING_SIZE) begin
      ring_log2_q <= merged[4:0];
      ring_mask   <= RING_IDX_W'((17'd1 << merged[4:0]) - 17'd1);
    end
  end

  assign ring_index_load  = (write_kind == W_RING_SIZE) || (write_kind == W_RING_WR_INDEX);
  assign ring_index_value = (write_kind == W_RING_SIZE) ? '0 : merged[RING_IDX_W-1:0] & ring_mask;
  assign ring_error_clear = (write_kind == W_RING_STATUS) && wr_strb[0] && wr_data[RING_ERROR_BIT];

  // Latch the high time word on a low-word read
  always_ff @(posedge clk) begin
    if (!bank_rst_n_q) begin
      time_hi_q <= '0;
      epoch_q   <= '0;
    end else if (rd_en && rd_addr == REG_TIME_LO) begin
      time_hi_q <= time_now[47:32];
      epoch_q   <= time_epoch;
    end
  end

  // Coalesce delivered records by count and time
  logic [COAL_PENDING_W-1:0] coal_limit;
  logic [COAL_TIMER_W-1:0] coal_time;
  logic records_set;

  assign coal_limit = (plain_q[P_COAL_COUNT][7:0] == '0) ? 8'd1 : plain_q[P_COAL_COUNT][7:0];
  assign coal_time = plain_q[P_COAL_TIME][COAL_TIMER_W-1:0];
  assign records_set = (delivered && (9'(coal_pending_q) + 9'd1 >= 9'(coal_limit))) ||
      (coal_pending_q != '0 && coal_time != '0 && 25'(coal_timer_q) + 25'd1 >= 25'(coal_time));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      coal_pending_q <= '0;
      coal_timer_q   <= '0;
    end else if (records_set) begin
      coal_pending_q <= '0;
      coal_timer_q   <= '0;
    end else begin
      if (delivered && coal_pending_q != '1) begin
        coal_pending_q <= coal_pending_q + 1'b1;
      end
      if (coal_pending_q != '0 && coal_timer_q != '1) begin
        coal_timer_q <= coal_timer_q + 1'b1;
      end
    end
  end

  // Remember the sweep for its done cause
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_q <= 1'b0;
    end else begin
      sweep_q <= sweep_busy;
    end
  end

  // Counter file. A counter read waits one cycle for the file's read data, and the read
  // completes in that second cycle.
  logic counter_hit;
  logic counter_start;
  logic counter_read_q;
  logic drop_reached;
  logic [31:0] counter_value;

  assign counter_hit   = rd_addr[15:8] == REG_COUNTER[15:8] && rd_addr[7:2] < 6'(CNT_NUM);
  assign counter_start = rd_try && counter_hit && !counter_read_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counter_read_q <= 1'b0;
    end else begin
      counter_read_q <= counter_start;
    end
  end

  swr_host_counters #(
      .HAS_AVG  (HAS_AVG),
      .HAS_RING (HAS_RING),
      .HAS_FLOOR(HAS_FLOOR)
  ) u_counters (
      .clk           (clk),
      .rst_n         (rst_n),
      .tb_event      (tb_cnt_event),
      .ingest_event  (ingest_cnt_event),
      .match_event   (match_cnt_event),
      .avg_event     (avg_cnt_event),
      .acc_exchange  (acc_exchange),
      .acc_integrity (acc_integrity),
      .acc_summary   (acc_summary),
      .delivered     (delivered),
      .ring_error_rsp(ring_error_rsp),
      .ring_stray    (ring_stray),
      .rd_start      (counter_start),
      .rd_index      (rd_addr[7:2]),
      .rd_value      (counter_value),
      .drop_thresh   (plain_q[P_DROP_THRESH]),
      .drop_reached  (drop_reached)
  );

  // Interrupt causes, a set in the clearing cycle wins
  logic [IRQ_CAUSES-1:0] irq_set;
  logic [IRQ_CAUSES-1:0] irq_clear;

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_RECORDS_BIT] = records_set;
    irq_set[IRQ_RING_ERROR_BIT] = ring_error_rsp;
    irq_set[IRQ_DROP_BIT] = drop_reached;
    irq_set[IRQ_STRAY_BIT] = ring_stray;
    irq_set[IRQ_SWEEP_DONE_BIT] = sweep_q && !sweep_busy;
    irq_set[IRQ_RING_IDLE_BIT] = ring_idle_event;
    irq_set[IRQ_INTEGRITY_BIT] = acc_exchange && acc_integrity != '0;
    irq_clear = (write_kind == W_IRQ_STATUS) ? IRQ_CAUSES'(wr_data & byte_mask) : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
    end
  end

  logic [IRQ_CAUSES-1:0] irq_enable;

  assign irq_enable = plain_q[P_IRQ_ENABLE][IRQ_CAUSES-1:0];
  assign irq = rst_n && |(irq_status_q & irq_enable);

  // Read multiplexer, an AND-OR of one-hot selects so that each input costs one gate input
  logic res_data_hit;
  logic [31:0] rd_counter;
  logic [31:0] rd_fifo;
  logic [31:0] rd_other;

  assign res_data_hit = !HAS_RING && rd_addr[15:5] == REG_RES_DATA[15:5];
  assign rd_counter = counter_hit ? counter_value : '0;
  assign rd_wait = (res_data_hit && fifo_records != '0 && !fifo_out_valid) ||
      (counter_hit && !counter_read_q);
  assign fifo_pop = rd_en && res_data_hit && fifo_records != '0;
  assign rd_fifo = (res_data_hit && fifo_records != '0) ? fifo_data : '0;

  always_comb begin
    rd_plain = '0;
    for (int unsigned index = 0; index < P_NUM; index++) begin
      rd_plain = rd_plain | ({32{rsel[index]}} & plain_q[index]);
    end
  end

  // Status and command registers
  always_comb begin
    rd_other = '0;
    rd_err   = 1'b0;
    if (rsel == '0 && !counter_hit && !res_data_hit) begin
      unique case (rd_addr)
        REG_ID: rd_other = ID_VALUE;
        REG_VERSION: rd_other = VERSION_VALUE;
        REG_BUILD: begin
          rd_other[BUILD_CHAINS_LSB+:3] = 3'(NUM_CHAINS);
          rd_other[BUILD_LOG2N_LSB+:4] = 4'(LOG2N_MAX);
          rd_other[BUILD_SESSIONS_LSB+:9] = 9'(NUM_SESSIONS);
          rd_other[BUILD_INITIATOR_BIT] = HAS_INIT;
          rd_other[BUILD_AVG_BIT] = HAS_AVG;
          rd_other[BUILD_RING_BIT] = HAS_RING;
        end
        REG_STATUS: begin
          rd_other[STATUS_SWEEP_BIT] = sweep_busy;
          rd_other[STATUS_WIN_BUSY_BIT] = win_busy;
        end
        REG_SPACE: rd_other = 32'(space);
        REG_RESERVED: rd_other = 32'(reserved);
        REG_TIME_LO: rd_other = time_now[31:0];
        REG_TIME_HI: rd_other = {epoch_q, 12'd0, time_hi_q};
        REG_IRQ_STATUS: rd_other = 32'(irq_status_q);
        REG_TB_INCR_INT: rd_other = 32'(incr_int);
        REG_TB_PHASE_TRIM: rd_other = phase_trim;
        REG_TB_LOAD_HI: rd_other = 32'(load_hi);
        REG_RES_STATUS: begin
          if (HAS_RING) begin
            rd_other[15:0] = res_held;
          end else begin
            rd_other[15:0]  = fifo_records;
            rd_other[18:16] = fifo_word;
          end
        end
        REG_RING_STATUS: begin
          rd_other[RING_IDLE_BIT] = ring_idle;
          rd_other[RING_ERROR_BIT] = ring_error;
          rd_other[RING_RUNNING_BIT] = ring_enable && !ring_error;
          rd_other[RING_BRESP_LSB+:2] = ring_bresp;
          rd_err = !HAS_RING;
        end
        REG_RING_SIZE: begin
          rd_other = 32'(ring_log2_q);
          rd_err   = !HAS_RING;
        end
        REG_RING_WR_INDEX: begin
          rd_other = 32'(ring_wr_index);
          rd_err   = !HAS_RING;
        end
        default: rd_err = 1'b1;
      endcase
      if (rd_err) begin
        rd_other = '0;
      end
    end
  end

  assign rd_data = rd_plain | rd_counter | rd_fifo | rd_other;

  // Ring controls
  assign ring_enable = HAS_RING && plain_q[P_RING_CTRL][RING_ENABLE_BIT];
  assign ring_cache = plain_q[P_RING_CTRL][RING_CACHE_LSB+:4];
  assign ring_prot = plain_q[P_RING_CTRL][RING_PROT_LSB+:3];
  assign ring_base = {plain_q[P_RING_BASE_HI], plain_q[P_RING_BASE_LO]};
  assign ring_rd_index = plain_q[P_RING_RD_INDEX][RING_IDX_W-1:0] & ring_mask;

  // Configuration to the units
  always_comb begin
    cfg = '0;
    cfg.tb.incr_int = incr_int;
    cfg.tb.incr_frac = ~incr_frac_n_q;
    cfg.tb.rate_trim = plain_q[P_TB_RATE_TRIM];
    cfg.tb.phase_trim_stb = phase_stb_q;
    cfg.tb.phase_trim_ps = phase_trim;
    cfg.tb.load_stb = load_stb_q;
    // TB_LOAD_LO cannot change between a TB_LOAD_HI write and its strobe, so it is not copied
    cfg.tb.load_value = {load_hi, plain_q[P_TB_LOAD_LO]};
    cfg.ingest.enable = plain_q[P_CTRL][CTRL_INGEST_EN_BIT];
    cfg.ingest.gap_limit = plain_q[P_INGEST_CTRL][15:0];
    cfg.cir.tail_start = plain_q[P_CIR_TAIL][IDX_W-1:0];
    cfg.cir.tail_log2len = plain_q[P_CIR_TAIL][19:16];
    cfg.det.noise_k = plain_q[P_DET_NOISE_K][15:0];
    cfg.det.peak_f = plain_q[P_DET_PEAK_F][15:0];
    cfg.det.window = plain_q[P_DET_WINDOW][IDX_W-1:0];
    cfg.det.precursor = plain_q[P_DET_WINDOW][16+:IDX_W];
    cfg.det.min_snr = plain_q[P_DET_MIN_SNR][SNR_W-1:0];
    cfg.det.lead_en = plain_q[P_INTEG_CTRL][INTEG_LEAD_BIT];
    cfg.det.spread_en = plain_q[P_INTEG_CTRL][INTEG_SPREAD_BIT];
    cfg.det.prepath_en = plain_q[P_INTEG_CTRL][INTEG_PREPATH_BIT];
    cfg.det.lead_span = plain_q[P_INTEG_LEAD][IDX_W-1:0];
    cfg.det.spread_ps = plain_q[P_INTEG_SPREAD][INTEG_SPREAD_W-1:0];
    cfg.det.prepath_span = plain_q[P_INTEG_PREPATH][IDX_W-1:0];
    cfg.det.prepath_guard = plain_q[P_INTEG_PREPATH][INTEG_PREPATH_GUARD_LSB+:IDX_W];
    cfg.det.prepath_k = plain_q[P_INTEG_PREPATH_K][15:0];
    cfg.refine.enable = plain_q[P_CTRL][CTRL_REFINE_EN_BIT];
    cfg.refine.fit_tol = plain_q[P_REFINE_CTRL][7:0];
    cfg.refine.path_thresh = plain_q[P_REFINE_CTRL][31:16];
    cfg.xchg.enable = plain_q[P_CTRL][CTRL_XCHG_EN_BIT];
    cfg.xchg.tick_cycles = plain_q[P_XCHG_TICK][19:0];
    cfg.xchg.xchg_timeout = plain_q[P_XCHG_TIMEOUT][23:0];
    cfg.xchg.report_timeout = plain_q[P_XCHG_REPORT][23:0];
    cfg.avg.trim_frac = plain_q[P_AVG_TRIM][7:0];
    cfg.avg.carrier_recip = plain_q[P_AVG_RECIP];
    cfg.avg.rtt_floor_en = plain_q[P_INTEG_CTRL][INTEG_RTT_FLOOR_BIT];
    cfg.avg.rtt_floor = plain_q[P_INTEG_RTT_FLOOR];
  end

endmodule
