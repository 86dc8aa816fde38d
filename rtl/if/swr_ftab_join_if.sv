// Frame table join between the matcher and the time base

interface swr_ftab_join_if (
    input logic clk,
    input logic rst_n
);

  import swr_pkg::*;

  typedef enum logic [1:0] {
    JOIN_CLAIM_RX = 2'd0,
    JOIN_CLAIM_TX = 2'd1,
    JOIN_CANCEL   = 2'd2
  } join_op_e;

  // Claim or cancel by tag on behalf of a matcher slot
  logic      req_valid;
  logic      req_ready;
  join_op_e  req_op;
  tag_t      req_tag;
  slot_t     req_slot;

  // Join answer: at once when the entry is complete, later when it is pending
  logic      rsp_valid;
  logic      rsp_ready;
  join_rsp_t rsp;

  modport matcher(output req_valid, output req_op, output req_tag, output req_slot, input req_ready,
                  input rsp_valid, input rsp, output rsp_ready);
  modport ftab(input req_valid, input req_op, input req_tag, input req_slot, output req_ready,
                output rsp_valid, output rsp, input rsp_ready);

endinterface
