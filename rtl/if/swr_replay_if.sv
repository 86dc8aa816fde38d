// Record replay for the zoom

interface swr_replay_if (
    input logic clk,
    input logic rst_n
);

  import swr_pkg::*;

  // Best chain held in the record buffer
  logic               best_valid;
  chain_t             best_chain;
  logic [LOG2N_W-1:0] best_log2n;
  logic [MAP_W-1:0]   best_map;

  // One pass of the best chain delayed by pass/8 sample
  logic               req_valid;
  logic               req_ready;
  logic [2:0]         req_pass;
  logic signed [IDX_W+1:0] req_center;
  logic               pass_done;

  modport ingest(output best_valid, output best_chain, output best_log2n, output best_map,
                 input req_valid, input req_pass, input req_center, output req_ready,
                 output pass_done);
  modport refine(input best_valid, input best_chain, input best_log2n, input best_map,
                 output req_valid, output req_pass, output req_center, input req_ready,
                 input pass_done);

endinterface
