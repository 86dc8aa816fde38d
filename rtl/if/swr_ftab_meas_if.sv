// Frame table access for measurement admission

interface swr_ftab_meas_if (
    input logic clk,
    input logic rst_n
);

  import swr_pkg::*;

  // Lookup of the RX event by tag, answered in the same cycle
  tag_t                          lookup_tag;
  logic                          lookup_hit;
  bw_e                           lookup_bw;
  logic [MAP_W-1:0]              lookup_map;
  logic [CHAIN_W-1:0]            lookup_chains_m1;
  logic signed [TOFF_W-1:0]      lookup_toff;

  // Status update, one per cycle, never refused
  logic                          mark_valid;
  tag_t                          mark_tag;
  meas_status_e                  mark_status;

  modport client(
      output lookup_tag, input lookup_hit, input lookup_bw, input lookup_map,
      input lookup_chains_m1, input lookup_toff,
      output mark_valid, output mark_tag, output mark_status);
  modport ftab(
      input lookup_tag, output lookup_hit, output lookup_bw, output lookup_map,
      output lookup_chains_m1, output lookup_toff,
      input mark_valid, input mark_tag, input mark_status);

endinterface
