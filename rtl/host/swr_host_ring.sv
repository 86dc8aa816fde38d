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

    // Records in
    input  logic             push,
    input  logic [REC_W-1:0] push_data,
    output logic             push_ready,
    output logic [PTR_W-1:0] held,

    // Control
    input logic                  enable,
    input logic [          63:0] base,
    input logic [           4:0] log2_size,
    input logic [RING_IDX_W-1:0] rd_index,
    input logic [           3:0] cache,
    input logic [           2:0] prot,
    input logic                  index_load,
    input logic [RING_IDX_W-1:0] index_value,
    input logic                  error_clear,

    // Status
    output logic [RING_IDX_W-1:0] wr_index,
    output logic [  RING_IDX_W:0] occupancy,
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

  logic [REC_W-1:0] buffer_q[BURSTS];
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
  logic wvalid_q;
  logic wlast_q;
  logic [BEAT_W-1:0] wdata_q;
  logic [63:0] awaddr_q;
  logic [3:0] awcache_q;
  logic [2:0] awprot_q;

  logic [RING_IDX_W-1:0] mask;
  logic [63:0] base_mask;
  logic [RING_IDX_W-1:0] next_slot;
  logic slot_free;
  logic start;
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic b_okay;
  logic bursting;

  assign mask = RING_IDX_W'((17'd1 << log2_size) - 17'd1);
  assign base_mask = (64'd1 << (log2_size + 5'(SLOT_SHIFT))) - 64'd1;
  assign next_slot = (issue_slot_q + 1'b1) & mask;
  assign slot_free = next_slot != rd_index;
  assign bursting = awvalid_q || wvalid_q;
  assign held = tail_q - head_q;
  assign push_ready = rst_n && held != PTR_W'(BURSTS);
  assign start = !bursting && enable && !error_q && issue_q != tail_q &&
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

  // Keep each record until its response, so that a failed burst can be sent again
  always_ff @(posedge clk) begin
    if (push) begin
      buffer_q[tail_q[ENTRY_W-1:0]] <= push_data;
    end
  end

  // Pointers and ring indices
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q       <= '0;
      issue_q      <= '0;
      tail_q       <= '0;
      wr_index_q   <= '0;
      issue_slot_q <= '0;
    end else begin
      if (push) begin
        tail_q <= tail_q + 1'b1;
      end
      if (delivered) begin
        head_q     <= head_q + 1'b1;
        wr_index_q <= (wr_index_q + 1'b1) & mask;
      end
      if (start) begin
        issue_q      <= issue_q + 1'b1;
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

  // Present one burst on the address and data channels
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      awvalid_q <= 1'b0;
      wvalid_q  <= 1'b0;
      wlast_q   <= 1'b0;
    end else if (start) begin
      awvalid_q <= 1'b1;
      wvalid_q  <= 1'b1;
      wlast_q   <= 1'b0;
    end else begin
      if (aw_fire) begin
        awvalid_q <= 1'b0;
      end
      if (w_fire) begin
        wlast_q <= 1'b1;
        if (wlast_q) begin
          wvalid_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      burst_entry_q <= issue_q[ENTRY_W-1:0];
      awaddr_q <= (base & ~base_mask) | (64'(issue_slot_q) << SLOT_SHIFT);
      awcache_q <= cache;
      awprot_q <= prot;
      wdata_q <= buffer_q[issue_q[ENTRY_W-1:0]][BEAT_W-1:0];
    end else if (w_fire && !wlast_q) begin
      wdata_q <= buffer_q[burst_entry_q][REC_W-1:BEAT_W];
    end
  end

  assign m_axi_awaddr = awaddr_q;
  assign m_axi_awlen = 8'd1;
  assign m_axi_awsize = 3'($clog2(BEAT_W / 8));
  assign m_axi_awburst = 2'b01;
  assign m_axi_awcache = awcache_q;
  assign m_axi_awprot = awprot_q;
  assign m_axi_awvalid = awvalid_q;
  assign m_axi_wdata = wdata_q;
  assign m_axi_wstrb = '1;
  assign m_axi_wlast = wlast_q;
  assign m_axi_wvalid = wvalid_q;
  assign m_axi_bready = rst_n;

  assign wr_index = wr_index_q;
  assign occupancy = {1'b0, (wr_index_q - rd_index) & mask};
  assign error = error_q;
  assign last_bresp = last_bresp_q;

endmodule
