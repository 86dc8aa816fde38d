// Scheduler to matcher exchange control

interface swr_xchg_if (
    input logic clk,
    input logic rst_n
);

  import swr_pkg::*;

  // Exchange or initiator burst opened, in the cycle the MAC takes the request
  logic               open_valid;
  session_t           open_session;
  gen_t               open_gen;
  token_t             open_token;
  role_e              open_role;
  logic               open_retry;
  logic [3:0]         open_retries_left;
  logic [15:0]        open_burst_seq;
  logic [5:0]         open_exchanges;
  logic [2:0]         open_avg_slot;

  // Outcome of an exchange or of a burst request
  logic               out_valid;
  logic               out_ready;
  session_t           out_session;
  gen_t               out_gen;
  token_t             out_token;
  outcome_e           out_kind;
  logic               out_fu_valid;
  ts_t                out_fu_t1;
  ts_t                out_fu_t4;

  // Initiator burst closed by the scheduler
  logic               close_valid;
  logic               close_ready;
  session_t           close_session;

  // Host abort or delete: every slot of the session ends with an aborted record
  logic               abort_valid;
  logic               abort_ready;
  session_t           abort_session;

  // Matcher slots given back, and with a burst's two the records it leaves unused
  logic               credit_valid;
  logic [1:0]         credit_count;
  logic [5:0]         credit_records;

  modport sched(
      output open_valid, output open_session, output open_gen, output open_token,
      output open_role, output open_retry, output open_retries_left, output open_burst_seq,
      output open_exchanges, output open_avg_slot,
      input out_valid, output out_ready, input out_session, input out_gen, input out_token,
      input out_kind, input out_fu_valid, input out_fu_t1, input out_fu_t4,
      output close_valid, input close_ready, output close_session,
      output abort_valid, input abort_ready, output abort_session,
      input credit_valid, input credit_count, input credit_records);
  modport matcher(
      input open_valid, input open_session, input open_gen, input open_token,
      input open_role, input open_retry, input open_retries_left, input open_burst_seq,
      input open_exchanges, input open_avg_slot,
      output out_valid, input out_ready, output out_session, output out_gen, output out_token,
      output out_kind, output out_fu_valid, output out_fu_t1, output out_fu_t4,
      input close_valid, output close_ready, input close_session,
      input abort_valid, output abort_ready, input abort_session,
      output credit_valid, output credit_count, output credit_records);

  modport mon(
      input open_valid, input open_session, input open_gen, input open_token,
      input open_role, input open_retry, input open_retries_left, input open_burst_seq,
      input open_exchanges, input open_avg_slot,
      input out_valid, input out_ready, input out_session, input out_gen, input out_token,
      input out_kind, input out_fu_valid, input out_fu_t1, input out_fu_t4,
      input close_valid, input close_ready, input close_session,
      input abort_valid, input abort_ready, input abort_session,
      input credit_valid, input credit_count, input credit_records);

endinterface
