// Matcher record, outcome and join request ports

module swr_matcher_emit
  import swr_pkg::*;
  import swr_matcher_pkg::*;
#(
    parameter bit HAS_INITIATOR = 1
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // the ports read only the delivery and claim flags
    input sflags_t flags,
    /* verilator lint_on UNUSEDSIGNAL */
    input tag_t [XCHG_SLOTS-1:0] tx_tag,
    input tag_t [XCHG_SLOTS-1:0] rx_tag,

    // Record passes: the slot to hand over next, and the fields the pass hands over
    output logic record_want,
    output slot_t record_slot,
    output logic record_avg,
    input logic record_load,
    input slot_t load_slot,
    input logic load_avg,
    input rec_info_t load_info,

    // Outcome passes
    output logic outcome_want,
    output slot_t outcome_slot,
    input logic outcome_load,
    input slot_t outcome_load_slot,
    input out_info_t outcome_info,
    input logic end_retired,
    output logic end_known,
    output slot_t end_slot,
    output slot_t end_partner,
    output burst_t end_burst,
    output logic [COUNT_W-1:0] end_unused,

    // Data word reads, held off while a follow-up is being written
    input logic data_hold,
    input logic data_written,
    input slot_t data_written_slot,
    output logic data_re,
    output logic [DATA_AW-1:0] data_raddr,
    input logic [DATA_W-1:0] data_rdata,

    // Records and the host's acceptance
    output logic rec_valid,
    input logic rec_ready,
    output xchg_rec_t rec_data,
    input logic rec_accepted,
    output logic [XCHG_SLOTS-1:0] rec_done,
    output logic [XCHG_SLOTS-1:0] acc_done,

    // Averaging transfers
    output logic avg_valid,
    input logic avg_ready,
    output avg_xchg_t avg_data,
    output logic [XCHG_SLOTS-1:0] avg_done,
    input logic floor_valid,
    input logic floor_flag,

    // Outcomes
    output logic out_valid,
    input logic out_ready,
    output session_t out_session,
    output gen_t out_gen,
    output token_t out_token,
    output outcome_e out_kind,
    output logic out_fu_valid,
    output ts_t out_fu_t1,
    output ts_t out_fu_t4,
    output logic [XCHG_SLOTS-1:0] out_done,

    // Join requests, picked one cycle before they are presented
    output logic req_valid,
    input logic req_ready,
    output logic req_cancel,
    output tag_t req_tag,
    output slot_t req_slot,
    output logic [XCHG_SLOTS-1:0] picked_tx,
    output logic [XCHG_SLOTS-1:0] picked_rx,
    output logic req_done,
    output logic req_is_tx
);

  logic [XCHG_SLOTS-1:0] ended;
  logic [XCHG_SLOTS-1:0] averaged;
  logic [XCHG_SLOTS-1:0] rec_want;
  logic [XCHG_SLOTS-1:0] avg_want;
  logic [XCHG_SLOTS-1:0] out_want;
  logic [XCHG_SLOTS-1:0] tx_want;
  logic [XCHG_SLOTS-1:0] rx_want;

  logic xfer_lock;
  logic xfer_avg;
  logic xfer_sent;
  slot_t xfer_slot;
  rec_info_t xfer_info;
  xchg_rec_t xfer_record;
  logic reuse;
  logic [2:0] read_next;
  logic capture_valid;
  logic [1:0] capture_word;
  logic words_full;
  slot_t words_slot;
  logic staged;
  logic xfer_release;
  logic [DATA_WORDS-2:0][DATA_W-1:0] words;
  logic [DATA_WORDS-1:0][DATA_W-1:0] staged_words;
  logic out_lock;
  slot_t out_slot;
  out_info_t out_info_q;
  logic out_known;
  logic req_lock;
  logic req_lock_tx;
  slot_t req_lock_slot;
  logic req_lock_cancel;
  tag_t req_lock_tag;
  logic [XCHG_SLOTS-1:0] tx_open;
  logic [XCHG_SLOTS-1:0] rx_open;
  slot_t open_first;
  slot_t cand_slot;
  logic cand_valid;
  logic cand_tx;
  logic pick_valid;

  logic [SEQ_W-1:0] sent_count;
  logic [SEQ_W-1:0] accepted_count;
  logic accepted_q;
  logic [SEQ_W-1:0] accepted_last;
  logic record_push;
  logic unaccepted_full;
  logic [XCHG_SLOTS-1:0] cand_tx_hot;
  logic [XCHG_SLOTS-1:0] cand_rx_hot;

  logic floor_push;
  logic floor_take;
  logic [SEQ_W-1:0] floor_sent;
  logic [SEQ_W-1:0] floor_answered;
  logic [SEQ_W-1:0] place_value;
  logic [XCHG_SLOTS-1:0] place_write;
  logic [XCHG_SLOTS-1:0][SEQ_W-1:0] place;
  logic [XCHG_SLOTS-1:0] floor_hit;
  logic [XCHG_SLOTS-1:0] floor_seen;
  logic [XCHG_SLOTS-1:0] floor_bits;

  // Find the slots that want each port
  // An exchange for the averaging unit goes there first, and its record waits for the floor
  // answer, which avg_pend marks from the transfer to the record.
  always_comb begin
    for (int i = 0; i < XCHG_SLOTS; i++) begin
      ended[i] = flags.ended[i] && flags.rec_pend[i];
      averaged[i] = HAS_INITIATOR && flags.role[i] == ROLE_INITIATOR && !flags.request[i] &&
          !flags.finish[i];
      rec_want[i] = ended[i] && (!averaged[i] || floor_seen[i]);
      avg_want[i] = ended[i] && averaged[i] && !flags.avg_pend[i];
      out_want[i] = flags.busy[i] && flags.out_pend[i] &&
          (!flags.complete[i] || (staged && !xfer_avg && xfer_slot == SLOT_W'(i)));
      tx_want[i] = flags.tx_state[i] == CL_REQ || flags.tx_state[i] == CL_CANCEL;
      rx_want[i] = flags.rx_state[i] == CL_REQ || flags.rx_state[i] == CL_CANCEL;
    end
  end

  // Ask for a record pass while the record side is idle, averaging first
  assign record_want = !xfer_lock &&
      ((HAS_INITIATOR && |avg_want) || (|rec_want && !unaccepted_full));
  assign record_avg = HAS_INITIATOR && |avg_want;
  assign record_slot = record_avg ? lowest(avg_want) : lowest(rec_want);
  assign outcome_want = !out_lock && |out_want;
  assign outcome_slot = lowest(out_want);

  // Lock one slot per port until its transfer. Records and averaging
  // transfers share one staged read of the data words.
  // A transfer of the slot whose words are still staged reads nothing. The staged words stay
  // while an outcome still needs the slot's stamps.
  assign xfer_release = xfer_sent && !(flags.out_pend[xfer_slot] && flags.complete[xfer_slot]);
  assign reuse = words_full && words_slot == load_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      xfer_lock <= 1'b0;
      xfer_avg  <= 1'b0;
      xfer_sent <= 1'b0;
      xfer_slot <= '0;
      out_lock  <= 1'b0;
      out_slot  <= '0;
      out_known <= 1'b0;
    end else begin
      if (xfer_lock) begin
        if (xfer_release) begin
          xfer_lock <= 1'b0;
          xfer_sent <= 1'b0;
        end else if ((avg_valid && avg_ready) || (rec_valid && rec_ready)) begin
          xfer_sent <= 1'b1;
        end
      end else if (record_load) begin
        xfer_lock <= 1'b1;
        xfer_avg  <= load_avg;
        xfer_slot <= load_slot;
      end
      if (end_retired) begin
        out_known <= 1'b0;
      end
      if (out_lock) begin
        out_lock <= !out_ready;
      end else if (outcome_load) begin
        out_lock  <= 1'b1;
        out_slot  <= outcome_load_slot;
        out_known <= 1'b1;
      end
    end
  end

  // Keep the outcome as its pass handed it over
  // An abort can end a slot whose re-send outcome is being presented, and the outcome must
  // hold still until it is taken.
  always_ff @(posedge clk) begin
    if (!out_lock && outcome_load) begin
      out_info_q <= outcome_info;
    end
    if (!xfer_lock && record_load) begin
      xfer_info <= load_info;
    end
  end

  // Name the burst whose end outcome was presented last, until it retires
  // An aborted burst ends with no outcome, possibly in the same slot, and must not retire
  // with the fields held here.
  assign end_known = out_known && out_info_q.kind == OUT_BURST_END;
  assign end_slot = out_slot;
  assign end_partner = out_info_q.partner;
  assign end_burst = out_info_q.burst;
  assign end_unused = out_info_q.unused;

  // Read the four data words, the last one left in the RAM's output register
  // No word is read while a write is on its way to the register file
  assign data_re = xfer_lock && !read_next[2] && !data_hold;
  assign data_raddr = {xfer_slot, read_next[1:0]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_next <= '0;
      capture_valid <= 1'b0;
      capture_word <= '0;
      words_full <= 1'b0;
      words_slot <= '0;
    end else begin
      capture_valid <= data_re;
      capture_word  <= data_raddr[1:0];
      if (xfer_lock) begin
        read_next <= read_next + 3'(data_re);
      end else if (record_load) begin
        read_next <= reuse ? 3'd4 : 3'd0;
      end
      if (data_re && data_raddr[1:0] == WORD_TX) begin
        words_full <= 1'b0;
        words_slot <= data_raddr[DATA_AW-1:2];
      end else if (data_re && data_raddr[1:0] == WORD_FU_HIGH) begin
        words_full <= 1'b1;
      end else if (data_written && data_written_slot == words_slot) begin
        words_full <= 1'b0;
      end
    end
  end

  assign staged = xfer_lock && read_next[2];

  always_ff @(posedge clk) begin
    if (capture_valid && capture_word != WORD_FU_HIGH) begin
      words[capture_word] <= data_rdata;
    end
  end

  always_comb begin
    staged_words = {data_rdata, words};
  end

  // Present records and averaging transfers
  assign xfer_record = build_record(xfer_info, staged_words, floor_bits[xfer_slot]);
  assign rec_valid = rst_n && staged && !xfer_avg && !xfer_sent;
  assign rec_data = xfer_record;
  assign avg_valid = rst_n && staged && xfer_avg && !xfer_sent;
  always_comb begin
    avg_data = '0;
    avg_data.session = xfer_info.session;
    avg_data.avg_slot = staged_words[WORD_TX][AVG_LSB+:AVG_W];
    avg_data.stamps_valid = xfer_info.status == XST_COMPLETE;
    // Take the initiator's stamps straight from the words, because only initiator exchanges are
    // averaged, and the record's role select would put its fan-out ahead of the RTT stage
    avg_data.t1 = xfer_info.report_seen ? staged_words[WORD_FU_LOW][TS_W-1:0] : '0;
    avg_data.t2 = xfer_info.rx_valid ? staged_words[WORD_RX][TS_W-1:0] : '0;
    avg_data.t3 = xfer_info.tx_valid ? staged_words[WORD_TX][TS_W-1:0] : '0;
    avg_data.t4 = xfer_info.report_seen ?
        {staged_words[WORD_FU_HIGH][TS_W-FU_SPLIT-1:0], staged_words[WORD_FU_LOW][DATA_W-1:TS_W]} :
        '0;
    avg_data.cfo_hz = xfer_info.rx_joined ? staged_cfo(staged_words) : '0;
    avg_data.integrity = xfer_record.integrity;
    avg_data.integrity.rtt_floor = 1'b0;
  end
  always_comb begin
    rec_done = '0;
    avg_done = '0;
    rec_done[xfer_slot] = rec_valid && rec_ready;
    avg_done[xfer_slot] = avg_valid && avg_ready;
  end

  // Present outcomes
  always_comb begin
    out_valid = rst_n && out_lock;
    out_session = out_info_q.session;
    out_gen = out_info_q.gen;
    out_token = out_info_q.token;
    out_kind = out_info_q.kind;
    out_fu_valid = out_info_q.stamps;
    // The stamps are left ungated, because the scheduler keeps them only with out_fu_valid and
    // a gate here would put the valid bit's fan-out ahead of the scheduler's turnaround add.
    out_fu_t1 = staged_words[WORD_TX][TS_W-1:0];
    out_fu_t4 = staged_words[WORD_RX][TS_W-1:0];
    out_done = '0;
    out_done[out_slot] = out_valid && out_ready;
  end

  // Choose the next join request, TX before RX within a slot
  // The choice is registered and checked again against the claim a cycle later, so the
  // priority search stays off the path into the slot states. The claim in flight is left
  // out because its state only settles after the transfer.
  always_comb begin
    tx_open = tx_want;
    rx_open = rx_want;
    if (req_lock) begin
      tx_open[req_lock_slot] = tx_open[req_lock_slot] && !req_lock_tx;
      rx_open[req_lock_slot] = rx_open[req_lock_slot] && req_lock_tx;
    end
    open_first = lowest(tx_open | rx_open);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cand_valid <= 1'b0;
      cand_slot  <= '0;
      cand_tx    <= 1'b0;
    end else begin
      cand_valid <= tx_open[open_first] || rx_open[open_first];
      cand_slot  <= open_first;
      cand_tx    <= tx_open[open_first];
    end
  end

  always_comb begin
    cand_tx_hot = '0;
    cand_rx_hot = '0;
    cand_tx_hot[cand_slot] = cand_valid && cand_tx;
    cand_rx_hot[cand_slot] = cand_valid && !cand_tx;
  end

  // Take the choice while its claim still waits
  assign picked_tx  = (req_lock ? '0 : cand_tx_hot) & tx_want;
  assign picked_rx  = (req_lock ? '0 : cand_rx_hot) & rx_want;
  assign pick_valid = |(picked_tx | picked_rx);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_lock <= 1'b0;
      req_lock_tx <= 1'b0;
      req_lock_slot <= '0;
      req_lock_cancel <= 1'b0;
      req_lock_tag <= '0;
    end else if (req_lock) begin
      req_lock <= !req_ready;
    end else if (pick_valid) begin
      req_lock <= 1'b1;
      req_lock_tx <= cand_tx;
      req_lock_slot <= cand_slot;
      if (cand_tx) begin
        req_lock_tag <= tx_tag[cand_slot];
        req_lock_cancel <= flags.tx_state[cand_slot] == CL_CANCEL;
      end else begin
        req_lock_tag <= rx_tag[cand_slot];
        req_lock_cancel <= flags.rx_state[cand_slot] == CL_CANCEL;
      end
    end
  end

  assign req_valid = rst_n && req_lock;
  assign req_cancel = req_lock_cancel;
  assign req_tag = req_lock_tag;
  assign req_slot = req_lock_slot;
  assign req_done = req_valid && req_ready;
  assign req_is_tx = req_lock_tx;

  // Count records sent and accepted
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent_count <= '0;
      accepted_count <= '0;
    end else begin
      if (rec_valid && rec_ready) begin
        sent_count <= sent_count + 1'b1;
      end
      if (rec_accepted) begin
        accepted_count <= accepted_count + 1'b1;
      end
    end
  end

  // Send no record while the acceptance count could wrap
  assign unaccepted_full = (sent_count - accepted_count) == '1;

  // Number the averaging transfers and the records, and keep each slot's place
  // A slot keeps the number of its averaging transfer until the floor answer and then the
  // number of its record until the host accepts it. The answers and the acceptances come in
  // order, so each goes to the waiting slot whose place equals its count. At most 16
  // transfers and 31 records wait, so no two waiting slots share a place.
  assign floor_push = HAS_INITIATOR && avg_valid && avg_ready;
  assign record_push = HAS_INITIATOR && rec_valid && rec_ready && xfer_info.averaged;
  assign place_value = floor_push ? floor_sent : sent_count;

  always_comb begin
    place_write = '0;
    place_write[xfer_slot] = floor_push || record_push;
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < XCHG_SLOTS; i++) begin
      if (place_write[i]) begin
        place[i] <= place_value;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      floor_sent <= '0;
      floor_answered <= '0;
    end else begin
      if (floor_push) begin
        floor_sent <= floor_sent + 1'b1;
      end
      if (floor_take) begin
        floor_answered <= floor_answered + 1'b1;
      end
    end
  end

  // Take a floor answer for the oldest transfer that waits for one
  assign floor_take = HAS_INITIATOR && floor_valid && floor_sent != floor_answered;

  always_comb begin
    for (int i = 0; i < XCHG_SLOTS; i++) begin
      floor_hit[i] = floor_take && flags.avg_pend[i] && !floor_seen[i] &&
          place[i] == floor_answered;
    end
  end

  // Keep each answer with its slot until the record leaves
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      floor_seen <= '0;
    end else begin
      for (int i = 0; i < XCHG_SLOTS; i++) begin
        if (floor_hit[i]) begin
          floor_seen[i] <= 1'b1;
        end else if (rec_done[i]) begin
          floor_seen[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < XCHG_SLOTS; i++) begin
      if (floor_hit[i]) begin
        floor_bits[i] <= floor_flag;
      end
    end
  end

  // Release an averaged exchange a cycle after the host accepts its record
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted_q <= 1'b0;
      accepted_last <= '0;
    end else begin
      accepted_q <= rec_accepted;
      if (rec_accepted) begin
        accepted_last <= accepted_count;
      end
    end
  end

  always_comb begin
    for (int i = 0; i < XCHG_SLOTS; i++) begin
      acc_done[i] = HAS_INITIATOR && accepted_q && flags.acc_pend[i] && place[i] == accepted_last;
    end
  end

endmodule
