// RX calibration store for unit testbenches

module tb_cal_store
  import swr_cfg_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic [CAL_ENTRIES*CAL_W-1:0] rx_cal,
    swr_tbl_rd_if.store                 port
);

  // Withhold a pseudo-random quarter of the grants, so the unit's request is seen to wait
  logic [4:0] lfsr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lfsr <= 5'h1F;
    end else begin
      lfsr <= {lfsr[3:0], lfsr[4] ^ lfsr[2]};
    end
  end

  assign port.gnt = port.req && lfsr[1:0] != 2'b00;

  // Answer one cycle after the grant
  always_ff @(posedge clk) begin
    port.rvalid <= rst_n && port.gnt;
    port.rdata  <= TBL_DW'(rx_cal[int'(port.index)*CAL_W+:CAL_W]);
  end

endmodule
