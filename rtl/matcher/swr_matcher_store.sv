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

    // Stage 2's burst entry and stamp
    input logic act,
    input logic burst_write,
    input logic burst_claim,
    input burst_t burst_index,
    input mburst_t burst_out,
    input logic row0_write,
    input logic row1_write,
    input logic stamp_load,
    input slot_t stamp_slot,
    input logic stamp_report,
    input logic [STAMP_W-1:0] xchg_tick,
    input logic [STAMP_W-1:0] report_tick,

    // Reads for the command moving into stage 2 and the one loading there
    input logic   r1_valid,
    input burst_t r1_bidx,
    input logic   r1_rows,
    input logic   r1_check,
    input slot_t  r1_slot,
    input logic   r1_move,
    input logic   r2_loading,
    input logic   r2_first_act,
    input burst_t r2_bidx,

    output mburst_t [BURSTS-1:0] bursts,
    output logic [BURSTS-1:0] burst_used,
    output mburst_t burst_in,
    output logic [STAMP_W-1:0] check_stamp,
    output logic store_idle,
    output logic store_we,
    output logic stamp_held
);

  burst_flags_t [BURSTS-1:0] burst_flags_q;
  logic store_re;
  logic [STORE_AW-1:0] store_raddr;
  /* verilator lint_off UNUSEDSIGNAL */  // the burst rows are narrower than the store
  logic [STORE_W-1:0] store_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [STORE_AW-1:0] store_waddr;
  logic [STORE_W-1:0] store_wdata;
  slot_t held_slot;
  logic [STAMP_W-1:0] held_value;
  logic row_we;
  logic [STORE_AW-1:0] row_waddr;
  logic [STORE_W-1:0] row_wdata;
  logic [STORE_W-1:0] row_wmask;
  logic row_we_q;
  logic [STORE_AW-1:0] row_waddr_q;
  logic [STORE_W-1:0] row_wdata_q;
  logic [STORE_W-1:0] row_wmask_q;
  burst_row0_t r2_row0;
  burst_row1_t r2_row1;

  // Show the burst flags, which a build without the initiator role never sets
  always_comb begin
    for (int k = 0; k < BURSTS; k++) begin
      bursts[k] = '0;
      bursts[k].used = HAS_INITIATOR && burst_used[k];
      bursts[k].live = HAS_INITIATOR && burst_flags_q[k].live;
      bursts[k].closed = HAS_INITIATOR && burst_flags_q[k].closed;
      bursts[k].aborted = HAS_INITIATOR && burst_flags_q[k].aborted;
      bursts[k].ack_valid = HAS_INITIATOR ? burst_flags_q[k].ack_valid : '0;
    end
  end

  // Write the flags of the burst entry that stage 2 names
  always_ff @(posedge clk) begin
    for (int k = 0; k < BURSTS; k++) begin
      if (!rst_n) begin
        burst_flags_q[k] <= '0;
      end else if (burst_write && burst_index == BURST_W'(k)) begin
        burst_flags_q[k].live <= burst_out.live;
        burst_flags_q[k].closed <= burst_out.closed;
        burst_flags_q[k].aborted <= burst_out.aborted;
        burst_flags_q[k].ack_valid <= burst_out.ack_valid;
      end
    end
  end

  // Read the session's burst rows, row 0 from stage 1 and row 1 while stage 2 loads, or the
  // row of the slot that a timeout check names
  always_comb begin
    store_re = 1'b0;
    store_raddr = burst_row(r1_bidx, 1'b0);
    if (r2_loading) begin
      store_re = 1'b1;
      store_raddr = burst_row(r2_bidx, 1'b1);
    end else if (r1_valid && r1_move) begin
      if (r1_check) begin
        store_re = 1'b1;
        store_raddr = slot_row(r1_slot);
      end else if (r1_rows) begin
        store_re = 1'b1;
      end
    end
  end

  // Keep the rows across the steps of one command, each step seeing the one before
  always_ff @(posedge clk) begin
    if (r2_loading) begin
      r2_row0 <= burst_row0_t'(store_rdata[BURST_ROW0_W-1:0]);
    end else if (act) begin
      r2_row0 <= row0_of(burst_out);
      r2_row1 <= row1_of(burst_out);
    end
  end

  always_comb begin
    burst_row1_t row1;
    row1 = r2_first_act ? burst_row1_t'(store_rdata[BURST_ROW1_W-1:0]) : r2_row1;
    burst_in = bursts[r2_bidx];
    burst_in.count = r2_row0.count;
    burst_in.limit = r2_row0.limit;
    burst_in.token = r2_row0.token;
    burst_in.newest = r2_row0.newest;
    burst_in.ack_token = row1.ack_token;
    burst_in.ack_tag = row1.ack_tag;
  end

  // Write a changed burst row, one a step
  assign store_we = act && (row0_write || row1_write);
  assign store_waddr = burst_row(burst_index, row1_write);
  assign store_wdata = row1_write ? STORE_W'(row1_of(burst_out)) : STORE_W'(row0_of(burst_out));

  // Stamp a slot opened or moved, in ticks of the state it waits in
  // Only a slot check stamps a slot into the report state. A stamp of a step that also writes a
  // burst row waits a cycle behind it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stamp_held <= 1'b0;
    end else begin
      stamp_held <= stamp_load && store_we;
    end
  end

  always_ff @(posedge clk) begin
    if (stamp_load) begin
      held_slot  <= stamp_slot;
      held_value <= stamp_report ? report_tick : xchg_tick;
    end
  end

  // Register the store's write port, because the macro's inputs need most of the cycle
  always_comb begin
    row_we = store_we || stamp_held || stamp_load;
    row_waddr = store_waddr;
    row_wdata = store_wdata;
    row_wmask = '1;
    if (!store_we) begin
      row_waddr = slot_row(stamp_held ? held_slot : stamp_slot);
      row_wdata = {
        stamp_held ? held_value : (stamp_report ? report_tick : xchg_tick), {STAMP_LSB{1'b0}}
      };
      row_wmask = {{STAMP_W{1'b1}}, {STAMP_LSB{1'b0}}};
    end
  end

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
      row_wmask_q <= row_wmask;
    end
  end

  assign store_idle = !row_we_q && !stamp_held;

  swr_ram_1r1w #(
      .DEPTH(STORE_DEPTH),
      .WIDTH(STORE_W),
      .MACRO(1'b1)
  ) u_store (
      .clk  (clk),
      .re   (store_re),
      .raddr(store_raddr),
      .rdata(store_rdata),
      .we   (row_we_q),
      .waddr(row_waddr_q),
      .wdata(row_wdata_q),
      .wmask(row_wmask_q)
  );

  always_ff @(posedge clk) begin
    for (int k = 0; k < BURSTS; k++) begin
      if (!rst_n) begin
        burst_used[k] <= 1'b0;
      end else if (burst_claim && burst_index == BURST_W'(k)) begin
        burst_used[k] <= 1'b1;
      end else if (burst_end[k]) begin
        burst_used[k] <= 1'b0;
      end
    end
  end

  assign check_stamp = store_rdata[STAMP_LSB+:STAMP_W];

endmodule
