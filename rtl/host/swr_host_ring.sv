// Result ring writer

module swr_host_ring
  import swr_pkg::*;
  import swr_reg_pkg::*;
#(
    parameter  int unsigned BURSTS = 4,
    localparam int unsigned PTR_W  = $clog2(BURSTS) + 1,
    localparam int unsigned BEAT_W = REC_W / 2
) (
    input logic clk,
    input logic rst_n,

    // Records in, copied word by word while the offer is held
    input  logic             offer,
    input  logic [REC_W-1:0] offer_data,
    output logic             copy,
    output logic             take,
    output logic [PTR_W-1:0] held,

    // Control
    input logic                  enable,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [          63:0] base,         // bits below a slot are ignored
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [RING_IDX_W-1:0] mask,
    input logic [RING_IDX_W-1:0] rd_index,
    input logic [           3:0] cache,
    input logic [           2:0] prot,
    input logic                  index_load,
    input logic [RING_IDX_W-1:0] index_value,
    input logic                  error_clear,

    // Status
    output logic [RING_IDX_W-1:0] wr_index,
    output logic [RING_IDX_W-1:0] room,
    output logic                  error,
    output logic                  idle,
    output logic [           1:0] last_bresp,
    output logic                  delivered,
    output logic                  error_rsp,
    output logic                  stray,
    output logic                  idle_event,

    // AXI4 write master
    output logic [        63:0] m_axi_awaddr,
    output logic [         7:0] m_axi_awlen,
    output logic [         2:0] m_axi_awsize,
    output logic [         1:0] m_axi_awburst,
    output logic [         3:0] m_axi_awcache,
    output logic [         2:0] m_axi_awprot,
    output logic                m_axi_awvalid,
    input  logic                m_axi_awready,
    output logic [  BEAT_W-1:0] m_axi_wdata,
    output logic [BEAT_W/8-1:0] m_axi_wstrb,
    output logic                m_axi_wlast,
    output logic                m_axi_wvalid,
    input  logic                m_axi_wready,
    input  logic [         1:0] m_axi_bresp,
    input  logic                m_axi_bvalid,
    output logic                m_axi_bready
);

  localparam int unsigned ENTRY_W = PTR_W - 1;
  localparam int unsigned SLOT_SHIFT = $clog2(REC_W / 8);

  // Records sit in a register file, three words a beat and eight rows an entry
  localparam int unsigned WORD_W = 46;
  localparam int unsigned BEAT_WORDS = (BEAT_W + WORD_W - 1) / WORD_W;
  localparam int unsigned REC_WORDS = 2 * BEAT_WORDS;
  localparam int unsigned LAST_W = BEAT_W - (BEAT_WORDS - 1) * WORD_W;
  localparam int unsigned HELD_W = BEAT_W - LAST_W;
  localparam int unsigned WORD_IDX_W = $clog2(REC_WORDS);
  localparam int unsigned ROW_W = ENTRY_W + WORD_IDX_W;

  typedef logic [WORD_IDX_W-1:0] word_idx_t;

  typedef enum logic [1:0] {
    BEAT_IDLE,
    BEAT_FETCH,
    BEAT_SEND
  } beat_state_e;

  logic [PTR_W-1:0] head_q;
  logic [PTR_W-1:0] issue_q;
  logic [PTR_W-1:0] tail_q;
  logic [PTR_W-1:0] inflight_q;
  logic [ENTRY_W-1:0] burst_entry_q;
  logic [RING_IDX_W-1:0] wr_index_q;
  logic [RING_IDX_W-1:0] issue_slot_q;
  logic error_q;
  logic idle_q;
  logic [1:0] last_bresp_q;
  logic awvalid_q;
  logic wlast_q;
  logic [3:0] awcache_q;
  logic [2:0] awprot_q;
  word_idx_t copy_word_q;
  beat_state_e beat_state_q;
  word_idx_t fetch_word_q;
  logic [HELD_W-1:0] beat_n_q;

  logic [RING_IDX_W-1:0] next_slot;
  logic slot_free;
  logic start;
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic b_okay;
  logic bursting;
  logic fetch;
  logic fetch_last;
  logic [WORD_W-1:0] copy_data;
  logic [WORD_W-1:0] read_data;

  assign next_slot = (issue_slot_q + 1'b1) & mask;
  assign slot_free = next_slot != rd_index;
  assign bursting = awvalid_q || beat_state_q != BEAT_IDLE;
  assign held = tail_q - head_q;
  // An error response holds off new bursts from its own cycle on
  assign start = !bursting && enable && !error_q && !error_rsp && issue_q != tail_q &&
      inflight_q != PTR_W'(BURSTS) && slot_free;
  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign w_fire = m_axi_wvalid && m_axi_wready;
  assign b_fire = m_axi_bvalid && m_axi_bready;
  assign stray = b_fire && inflight_q == '0;
  assign b_okay = !m_axi_bresp[1];
  assign error_rsp = b_fire && !stray && !b_okay;
  assign delivered = b_fire && !stray && !error_q && b_okay;
  assign idle = !bursting && inflight_q == '0;
  assign idle_event = idle && !idle_q && !enable;

  // Copy the offered record one word a cycle, and take it with its last word
  assign copy = rst_n && offer && held != PTR_W'(BURSTS);
  assign take = copy && copy_word_q == word_idx_t'(REC_WORDS - 1);

  always_comb begin
    copy_data = '0;
    for (int unsigned word = 0; word < REC_WORDS; word++) begin
      if (copy_word_q == word_idx_t'(word)) begin
        copy_data = offer_data[(word/BEAT_WORDS)*BEAT_W+(word%BEAT_WORDS)*WORD_W+:WORD_W];
        if (word % BEAT_WORDS == BEAT_WORDS - 1) begin
          copy_data = WORD_W'(offer_data[(word/BEAT_WORDS)*BEAT_W+HELD_W+:LAST_W]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_word_q <= '0;
    end else if (take) begin
      copy_word_q <= '0;
    end else if (copy) begin
      copy_word_q <= copy_word_q + 1'b1;
    end
  end

  // Keep each record until its response, so that a failed burst can be sent again
  swr_ram_1r1w #(
      .DEPTH(BURSTS * (1 << WORD_IDX_W)),
      .WIDTH(WORD_W),
      .MACRO(1'b1)
  ) u_records (
      .clk  (clk),
      .re   (fetch),
      .raddr({burst_entry_q, fetch_word_q}),
      .rdata(read_data),
      .we   (copy),
      .waddr(ROW_W'({tail_q[ENTRY_W-1:0], copy_word_q})),
      .wdata(copy_data)
  );

  // Pointers and ring indices
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q       <= '0;
      issue_q      <= '0;
      tail_q       <= '0;
      wr_index_q   <= '0;
      issue_slot_q <= '0;
    end else begin
      if (take) begin
        tail_q <= tail_q + 1'b1;
      end
      if (delivered) begin
        head_q     <= head_q + 1'b1;
        wr_index_q <= (wr_index_q + 1'b1) & mask;
      end
      if (start) begin
        issue_q <= issue_q + 1'b1;
      end
      if (aw_fire) begin
        issue_slot_q <= next_slot;
      end
      if (index_load) begin
        wr_index_q   <= index_value;
        issue_slot_q <= index_value;
        issue_q      <= head_q;
      end else if (error_clear) begin
        issue_slot_q <= wr_index_q;
        issue_q      <= head_q;
      end
    end
  end

  // Error and response tracking
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inflight_q   <= '0;
      error_q      <= 1'b0;
      last_bresp_q <= '0;
      idle_q       <= 1'b1;
    end else begin
      inflight_q <= inflight_q + PTR_W'(aw_fire) - PTR_W'(b_fire && !stray);
      idle_q <= idle;
      if (error_rsp && !error_q) begin
        error_q      <= 1'b1;
        last_bresp_q <= m_axi_bresp;
      end else if (error_clear) begin
        error_q <= 1'b0;
      end
    end
  end

  // Address channel
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      awvalid_q <= 1'b0;
    end else if (start) begin
      awvalid_q <= 1'b1;
    end else if (aw_fire) begin
      awvalid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      burst_entry_q <= issue_q[ENTRY_W-1:0];
      awcache_q <= cache;
      awprot_q <= prot;
    end
  end

  // Fetch the words of a beat and offer it once the last word is on the read port.
  // The read port holds its word while the beat waits, so that word needs no register.
  assign fetch = beat_state_q == BEAT_FETCH;
  assign fetch_last = fetch && (fetch_word_q == word_idx_t'(BEAT_WORDS - 1) ||
                                fetch_word_q == word_idx_t'(REC_WORDS - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_state_q <= BEAT_IDLE;
      fetch_word_q <= '0;
      wlast_q      <= 1'b0;
    end else begin
      unique case (beat_state_q)
        BEAT_IDLE: begin
          if (start) begin
            beat_state_q <= BEAT_FETCH;
            fetch_word_q <= '0;
            wlast_q      <= 1'b0;
          end
        end
        BEAT_FETCH: begin
          fetch_word_q <= fetch_word_q + 1'b1;
          if (fetch_last) begin
            beat_state_q <= BEAT_SEND;
          end
        end
        BEAT_SEND: begin
          if (w_fire) begin
            beat_state_q <= wlast_q ? BEAT_IDLE : BEAT_FETCH;
            wlast_q      <= 1'b1;
          end
        end
        default: beat_state_q <= BEAT_IDLE;
      endcase
    end
  end

  // Capture the earlier words of the beat as they arrive, inverted, so that the flops drive
  // the write data port without an inverter
  word_idx_t capture_word;

  assign capture_word = fetch_word_q - 1'b1;

  always_ff @(posedge clk) begin
    if (fetch && fetch_word_q != '0 && fetch_word_q != word_idx_t'(BEAT_WORDS)) begin
      for (int unsigned part = 0; part < BEAT_WORDS - 1; part++) begin
        if (capture_word == word_idx_t'(part) ||
            capture_word == word_idx_t'(part + BEAT_WORDS)) begin
          beat_n_q[part*WORD_W+:WORD_W] <= ~read_data;
        end
      end
    end
  end

  // RING_SIZE is at most 16, so base bits above the slot index pass unmasked and the bits below it
  // are zero. The slot is already reduced modulo the size.
  assign m_axi_awaddr = {
    base[63:RING_IDX_W+SLOT_SHIFT],
    (base[RING_IDX_W+SLOT_SHIFT-1:SLOT_SHIFT] & ~mask) | issue_slot_q,
    SLOT_SHIFT'(0)
  };
  assign m_axi_awlen = 8'd1;
  assign m_axi_awsize = 3'($clog2(BEAT_W / 8));
  assign m_axi_awburst = 2'b01;
  assign m_axi_awcache = awcache_q;
  assign m_axi_awprot = awprot_q;
  assign m_axi_awvalid = rst_n && awvalid_q;
  assign m_axi_wdata = {read_data[LAST_W-1:0], ~beat_n_q};
  assign m_axi_wstrb = '1;
  assign m_axi_wlast = wlast_q;
  assign m_axi_wvalid = rst_n && beat_state_q == BEAT_SEND;
  assign m_axi_bready = rst_n;

  assign wr_index = wr_index_q;
  // Free slots: size minus one minus (wr_index - rd_index), all modulo the size
  assign room = (rd_index - wr_index_q - 1'b1) & mask;
  assign error = error_q;
  assign last_bresp = last_bresp_q;

endmodule
