// Join opcodes by name

module swr_join_op_names (
    swr_ftab_join_if.ftab link,
    output logic claim_rx,
    output logic claim_tx,
    output logic cancel
);

  assign claim_rx = link.req_op == link.JOIN_CLAIM_RX;
  assign claim_tx = link.req_op == link.JOIN_CLAIM_TX;
  assign cancel = link.req_op == link.JOIN_CANCEL;

endmodule
