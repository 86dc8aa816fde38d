// Frame table access for measurement admission

interface swr_ftab_meas_if (
    input logic clk,
    input logic rst_n
);

  import swr_pkg::*;

  // Lookup of the RX event by tag, answered in the same cycle
  tag_t                       lookup_tag;
  logic                       lookup_hit;

  // Read of an entry's RX parameters, the fields one cycle after the grant
  logic                       param_req;
  tag_t                       param_tag;
  logic                       param_gnt;
  logic                       param_live;
  bw_e                        param_bw;
  logic         [  MAP_W-1:0] param_map;
  logic         [CHAIN_W-1:0] param_chains_m1;
  logic signed  [ TOFF_W-1:0] param_toff;

  // Status update, one per cycle, never refused
  logic                       mark_valid;
  tag_t                       mark_tag;
  meas_status_e               mark_status;

  modport client(
      output lookup_tag, input lookup_hit,
      output param_req, output param_tag, input param_gnt, input param_live, input param_bw,
      input param_map, input param_chains_m1, input param_toff,
      output mark_valid, output mark_tag, output mark_status);
  modport ftab(
      input lookup_tag, output lookup_hit,
      input param_req, input param_tag, output param_gnt, output param_live, output param_bw,
      output param_map, output param_chains_m1, output param_toff,
      input mark_valid, input mark_tag, input mark_status);

endinterface
