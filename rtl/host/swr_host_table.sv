// Calibration and tone-map table

module swr_host_table
  import swr_cfg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Unit read ports, highest priority first
    swr_tbl_rd_if.store admit,
    swr_tbl_rd_if.store toa,
    swr_tbl_rd_if.store detect,
    swr_tbl_rd_if.store refine,

    // Host access, held until acknowledged
    input  logic              host_req,
    input  logic              host_write,
    input  logic [TBL_AW-1:0] host_index,
    input  logic [TBL_DW-1:0] host_wdata,
    input  logic [TBL_DW-1:0] host_wmask,
    output logic              host_ack,
    output logic [TBL_DW-1:0] host_rdata,
    output logic              sweeping
);

  localparam int unsigned PORTS = 5;
  localparam int unsigned P_HOST = 4;

  if (TBL_RD_LATENCY != 1) begin : g_latency_check
    $error("swr_host_table serves reads one cycle after the grant");
  end

  // Clear every entry after reset, one per cycle
  logic [TBL_AW-1:0] sweep_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweeping <= 1'b1;
      sweep_index <= '0;
    end else if (sweeping) begin
      sweep_index <= sweep_index + 1'b1;
      if (sweep_index == TBL_AW'(TBL_ENTRIES - 1)) begin
        sweeping <= 1'b0;
      end
    end
  end

  // Grant the lowest requesting port, and none in reset. The host waits out the sweep and its own
  // read in flight, so a request still held in its acknowledge cycle starts no second access.
  logic [PORTS-1:0] req;
  logic [PORTS-1:0][TBL_AW-1:0] index;
  logic [PORTS-1:0] gnt;
  logic [PORTS-1:0] gnt_q;

  assign req = {
    host_req && !sweeping && !gnt_q[P_HOST], refine.req, detect.req, toa.req, admit.req
  } & {PORTS{rst_n}};
  assign index = {host_index, refine.index, detect.index, toa.index, admit.index};
  assign gnt = req & (~req + PORTS'(1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gnt_q <= '0;
    end else begin
      gnt_q <= gnt;
    end
  end

  assign admit.gnt  = gnt[0];
  assign toa.gnt    = gnt[1];
  assign detect.gnt = gnt[2];
  assign refine.gnt = gnt[3];

  // Select the granted index
  logic [TBL_AW-1:0] read_index;
  logic read_enable;

  always_comb begin
    read_index = '0;
    for (int unsigned port = 0; port < PORTS; port++) begin
      read_index |= index[port] & {TBL_AW{gnt[port]}};
    end
  end

  assign read_enable = (gnt != '0) && !(gnt[P_HOST] && host_write);

  // The sweep and host writes share the write port. A host write is granted only in a cycle
  // with no unit read, so no read meets a write on the same entry outside the sweep.
  logic write_enable;
  logic [TBL_AW-1:0] write_index;
  logic [TBL_DW-1:0] write_data;
  logic [TBL_DW-1:0] write_mask;

  // Write nothing in reset, where the sweep flops still hold their power-up values
  assign write_enable = rst_n && (sweeping || (gnt[P_HOST] && host_write));
  assign write_index  = sweeping ? sweep_index : host_index;
  assign write_data   = sweeping ? '0 : host_wdata;
  assign write_mask   = sweeping ? '1 : host_wmask;

  logic [TBL_DW-1:0] ram_rdata;

  swr_ram_1r1w #(
      .DEPTH(TBL_ENTRIES),
      .WIDTH(TBL_DW),
      .MACRO(1'b1)
  ) u_ram (
      .clk  (clk),
      .re   (read_enable),
      .raddr(read_index),
      .rdata(ram_rdata),
      .we   (write_enable),
      .waddr(write_index),
      .wdata(write_data),
      .wmask(write_mask)
  );

  // Reads during the sweep return the cleared word
  logic zero_q;
  logic [TBL_DW-1:0] read_data;

  always_ff @(posedge clk) begin
    zero_q <= sweeping;
  end

  assign read_data = zero_q ? '0 : ram_rdata;

  assign admit.rvalid = rst_n && gnt_q[0];
  assign toa.rvalid = rst_n && gnt_q[1];
  assign detect.rvalid = rst_n && gnt_q[2];
  assign refine.rvalid = rst_n && gnt_q[3];
  assign admit.rdata = read_data;
  assign toa.rdata = read_data;
  assign detect.rdata = read_data;
  assign refine.rdata = read_data;

  assign host_ack = gnt_q[P_HOST];
  assign host_rdata = read_data;

endmodule
