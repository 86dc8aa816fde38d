// Calibration and tone-map table checker

module swr_host_table_chk
  import swr_cfg_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   sweeping,
    input logic [3:0]             unit_req,
    input logic [3:0][TBL_AW-1:0] unit_index,
    input logic [3:0]             unit_gnt,
    input logic [3:0]             unit_rvalid,
    input logic                   host_req,
    input logic                   host_ack,
    input logic                   read_enable,
    input logic                   write_enable
);

  default clocking cb @(posedge clk);
  endclocking

  // The admission is granted in the cycle it asks, and one port at a time
  assert property (disable iff (!rst_n) unit_req[0] |-> unit_gnt[0])
  else $error("table: admission read not granted at once");

  assert property (disable iff (!rst_n) $onehot0(unit_gnt) && (unit_gnt & ~unit_req) == '0)
  else $error("table: grant without a request or more than one grant");

  // A unit holds its request and entry until granted
  for (genvar port = 0; port < 4; port++) begin : g_port
    assert property (disable iff (!rst_n)
        unit_req[port] && !unit_gnt[port] |=> unit_req[port] && $stable(
        unit_index[port]
    ))
    else $error("table: read request %0d dropped or changed before its grant", port);

    assert property (disable iff (!rst_n) unit_req[port] |-> 32'(unit_index[port]) < TBL_ENTRIES)
    else $error("table: read request %0d beyond the table", port);

    // A grant sampled in reset is no grant, so the first cycle after reset has no read data
    assert property (disable iff (!rst_n) unit_rvalid[port] == ($past(rst_n) && $past(
        unit_gnt[port]
    )))
    else $error("table: read data %0d not one cycle after its grant", port);
  end

  // A host write never shares a cycle with a read, and nothing of the host runs in the clear
  assert property (disable iff (!rst_n) write_enable && !sweeping |-> !read_enable)
  else $error("table: host write in the cycle of a read");

  assert property (disable iff (!rst_n) sweeping |-> !host_ack)
  else $error("table: host access served during the clear");

  assert property (disable iff (!rst_n) host_ack |-> host_req)
  else $error("table: host acknowledged without a request");

endmodule

bind swr_host_table swr_host_table_chk u_host_table_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .sweeping    (sweeping),
    .unit_req    (req[3:0]),
    .unit_index  (index[3:0]),
    .unit_gnt    (gnt[3:0]),
    .unit_rvalid ({refine.rvalid, detect.rvalid, toa.rvalid, admit.rvalid}),
    .host_req    (host_req),
    .host_ack    (host_ack),
    .read_enable (read_enable),
    .write_enable(write_enable)
);
