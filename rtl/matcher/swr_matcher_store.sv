// Matcher slot store and burst flags

module swr_matcher_store
  import swr_pkg::*;
  import swr_matcher_pkg::*;
#(
    parameter bit HAS_INITIATOR = 1
) (
    input logic clk,
    input logic rst_n,
    input logic [BURSTS-1:0] burst_end,

    // Stage 2's slot row, burst rows and burst flags
    input logic act,
    input logic row_write,
    input slot_t row_slot,
    input srow_t row_data,
    input logic burst_write,
    input logic burst_claim,
    input burst_t burst_index,
    input mburst_t burst_out,
    input logic row0_write,
    input logic row1_write,

    // Stage 1's reads, one row a cycle
    input logic re,
    input logic [STORE_AW-1:0] raddr,
    output logic [STORE_W-1:0] rdata,

    output burst_flags_t [BURSTS-1:0] burst_flags,
    output logic [BURSTS-1:0] burst_used,
    output logic store_idle,
    output logic store_we
);

  burst_flags_t [BURSTS-1:0] burst_flags_q;
  logic row0_pend;
  logic row1_pend;
  logic row1_next;
  burst_t pend_index;
  burst_row0_t pend_row0;
  burst_row1_t next_row1;
  logic row_we;
  logic [STORE_AW-1:0] row_waddr;
  logic [STORE_W-1:0] row_wdata;
  logic row_we_q;
  logic [STORE_AW-1:0] row_waddr_q;
  logic [STORE_W-1:0] row_wdata_q;
  logic [STORE_W-1:0] ram_rdata;
  logic forward_q;
  logic [STORE_W-1:0] forward_data_q;

  // Show the burst flags, which a build without the initiator role never sets
  always_comb begin
    for (int k = 0; k < BURSTS; k++) begin
      burst_flags[k] = HAS_INITIATOR ? burst_flags_q[k] : '0;
    end
  end

  // Write the flags of the burst entry that stage 2 names
  always_ff @(posedge clk) begin
    for (int k = 0; k < BURSTS; k++) begin
      if (!rst_n) begin
        burst_flags_q[k] <= '0;
      end else if (act && burst_write && burst_index == BURST_W'(k)) begin
        burst_flags_q[k].live <= burst_out.live;
        burst_flags_q[k].closed <= burst_out.closed;
        burst_flags_q[k].aborted <= burst_out.aborted;
        burst_flags_q[k].ack_valid <= burst_out.ack_valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < BURSTS; k++) begin
      if (!rst_n) begin
        burst_used[k] <= 1'b0;
      end else if (act && burst_claim && burst_index == BURST_W'(k)) begin
        burst_used[k] <= 1'b1;
      end else if (burst_end[k]) begin
        burst_used[k] <= 1'b0;
      end
    end
  end

  // Queue the burst rows behind the slot row, one write a cycle
  // The slot row goes in the act cycle, burst row 0 a cycle later and row 1 two cycles later,
  // so the next pass, which acts no earlier than three cycles on, never meets them. Row 1
  // is written from the register its act loaded, which that pass cannot reload before then.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row0_pend <= 1'b0;
      row1_pend <= 1'b0;
      row1_next <= 1'b0;
    end else begin
      row0_pend <= act && row0_write;
      row1_next <= act && row1_write;
      row1_pend <= row1_next;
    end
  end

  always_ff @(posedge clk) begin
    if (act && (row0_write || row1_write)) begin
      pend_index <= burst_index;
      pend_row0  <= row0_of(burst_out);
      next_row1  <= row1_of(burst_out);
    end
  end

  always_comb begin
    row_we = 1'b0;
    row_waddr = slot_row(row_slot);
    row_wdata = STORE_W'(row_data);
    if (act && row_write) begin
      row_we = 1'b1;
    end else if (row0_pend) begin
      row_we = 1'b1;
      row_waddr = burst_row(pend_index, 1'b0);
      row_wdata = STORE_W'(pend_row0);
    end else if (row1_pend) begin
      row_we = 1'b1;
      row_waddr = burst_row(pend_index, 1'b1);
      row_wdata = STORE_W'(next_row1);
    end
  end

  assign store_we = row_we;

  // Register the store's write port, because the macro's inputs need most of the cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_we_q <= 1'b0;
    end else begin
      row_we_q <= row_we;
    end
  end

  always_ff @(posedge clk) begin
    if (row_we) begin
      row_waddr_q <= row_waddr;
      row_wdata_q <= row_wdata;
    end
  end

  assign store_idle = !row_we_q && !row0_pend && !row1_pend && !row1_next;

  // Forward a row that the macro writes in the cycle it is read
  // Every write is a whole row, so the written word is the answer. The data is kept from every
  // write, which keeps the read address off the path into its flops, because a read's data is
  // used only in the cycle after the read.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      forward_q <= 1'b0;
    end else begin
      forward_q <= re && row_we_q && row_waddr_q == raddr;
    end
  end

  always_ff @(posedge clk) begin
    if (row_we_q) begin
      forward_data_q <= row_wdata_q;
    end
  end

  assign rdata = forward_q ? forward_data_q : ram_rdata;

  swr_ram_1r1w #(
      .DEPTH(STORE_DEPTH),
      .WIDTH(STORE_W),
      .MACRO(1'b1)
  ) u_store (
      .clk  (clk),
      .re   (re),
      .raddr(raddr),
      .rdata(ram_rdata),
      .we   (row_we_q),
      .waddr(row_waddr_q),
      .wdata(row_wdata_q)
  );

endmodule
