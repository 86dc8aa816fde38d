// Averaging unit checker

module swr_rtt_avg_chk
  import swr_pkg::*;
#(
    parameter int unsigned ANSWER_MAX = 163
) (
    input logic clk,
    input logic rst_n,

    input logic       claim_valid,
    input logic       claim_ready,
    input logic [2:0] claim_slot,
    input logic       free_valid,
    input logic [2:0] free_slot,
    input logic       open_burst,
    input logic [2:0] open_slot,
    input logic [7:0] free_mask,
    input logic [7:0] drain_mask,
    input logic [7:0] claimed_mask,

    input logic            xin_valid,
    input logic            xin_ready,
    input avg_xchg_t       xin_data,
    input logic            calc_busy,
    input logic            xin_take,
    input logic            xin_compute,
    input logic            floor_valid,
    input logic            floor_flag,
    input logic            calc_accept,
    input logic      [2:0] calc_slot,
    input logic            chain_request,
    input logic            mult_req_ready,
    input logic            insert_busy,
    input logic      [2:0] insert_slot,
    input logic            insert_ram_en,
    input logic            close_rd_grant,
    input logic            close_start,
    input logic      [2:0] close_pick,

    input logic         sum_valid,
    input logic         sum_ready,
    input logic [255:0] sum_data,

    input logic       finish_returned,
    input logic [4:0] finish_pending,
    input logic       close_busy,
    input logic [2:0] close_slot,
    input logic [7:0] closing_mask,

    input logic         burst_counted,
    input logic         orphan_counted,
    input avg_cnt_evt_t cnt_event
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Keep the ports closed in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !claim_ready && !xin_ready && !sum_valid);

  // Check that claims, frees and opens name slots in the right state
  a_claim_free_slot :
  assert property (claim_valid && claim_ready |-> free_mask[claim_slot]);

  // Sample the reset with the ready, so a reset released on the clock edge does not race
  a_claim_ready_exact :
  assert property (rst_n |-> claim_ready == (free_mask != '0));

  a_free_claimed :
  assert property (free_valid |-> claimed_mask[free_slot]);

  a_open_claimed :
  assert property (open_burst |-> claimed_mask[open_slot]);

  // Take one exchange at a time
  a_busy_not_ready :
  assert property (calc_busy |-> !xin_ready);

  // Never count a transfer and a finished RTT in one cycle, as they share one counter update
  a_one_count_source :
  assert property (!(xin_take && calc_accept));

  // Expect the exchange held steady from the cycle its peer interval is taken
  a_exchange_held :
  assert property (xin_valid && !xin_ready |=> xin_valid && $stable(xin_data));

  // Answer every transfer once, in order and within the bound
  logic answer_owed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answer_owed <= 1'b0;
    end else if (xin_take) begin
      answer_owed <= 1'b1;
    end else if (floor_valid) begin
      answer_owed <= 1'b0;
    end
  end

  a_answer_owed :
  assert property (floor_valid |-> answer_owed);

  a_answer_before_next :
  assert property (xin_take |-> !answer_owed);

  a_answer_in_time :
  assert property (xin_take |-> ##[1:ANSWER_MAX] floor_valid);

  a_flag_with_answer :
  assert property (floor_flag |-> floor_valid);

  // Answer a transfer without an RTT in the next cycle, with the flag clear
  a_blank_answer :
  assert property (xin_take && !xin_compute |=> floor_valid && !floor_flag);

  c_floor_flag :
  cover property (floor_valid && floor_flag);

  // Take the second RTT product in the cycle the first returns
  a_chain_taken :
  assert property (chain_request |-> mult_req_ready);

  // Never give the RAM port to the insertion and the close read together
  a_ram_one_access :
  assert property (!(insert_ram_en && close_rd_grant));

  // Close a burst only behind its last value
  a_close_behind_values :
  assert property (close_start |-> !(calc_busy && calc_slot == close_pick) &&
      !(insert_busy && insert_slot == close_pick));

  // Hold the summary until it is taken
  a_summary_hold :
  assert property (sum_valid && !sum_ready |=> sum_valid && $stable(sum_data));

  a_summary_type :
  assert property (sum_valid |-> sum_data[3:0] == 4'd2);

  // Set cause 4 of the summary exactly when an exchange was left out by the floor
  summary_rec_t record;

  assign record = sum_data;

  a_summary_floor_cause :
  assert property (sum_valid |-> record.integrity.rtt_floor == (record.n_flagged != '0));

  a_summary_flagged_dropped :
  assert property (sum_valid |-> record.n_flagged <= record.n_dropped);

  c_summary_floor_cause :
  cover property (sum_valid && sum_ready && record.integrity.rtt_floor);

  // Expect every burst credit return
  a_finish_expected :
  assert property (finish_returned |-> finish_pending != '0);

  a_drain_only_pending :
  assert property (drain_mask != '0 |-> finish_pending != '0 || ($past(
      rst_n
  ) && $past(
      finish_pending
  ) != '0));

  // Close exactly the slot marked closing
  a_closing_slot :
  assert property (close_busy |-> closing_mask == (8'd1 << close_slot));

  a_closing_idle :
  assert property (!close_busy |-> closing_mask == '0);

  // Pulse each counter event exactly one cycle after its event
  a_bursts_pulse :
  assert property ($past(rst_n) |-> cnt_event.bursts == $past(burst_counted));

  a_orphans_pulse :
  assert property ($past(rst_n) |-> cnt_event.orphans == $past(orphan_counted));

endmodule

bind swr_rtt_avg swr_rtt_avg_chk u_rtt_avg_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .claim_valid    (avg_claim_valid),
    .claim_ready    (avg_claim_ready),
    .claim_slot     (avg_claim_slot),
    .free_valid     (avg_free_valid),
    .free_slot      (avg_free_slot),
    .open_burst     (open_burst),
    .open_slot      (xchg.open_avg_slot),
    .free_mask      (free_mask),
    .drain_mask     (drain_mask),
    .claimed_mask   (claimed_mask),
    .xin_valid      (xchg_in.valid),
    .xin_ready      (xchg_in.ready),
    .xin_data       (xchg_in.data),
    .calc_busy      (calc_busy),
    .xin_take       (take),
    .xin_compute    (compute),
    .floor_valid    (floor_valid),
    .floor_flag     (floor_flag),
    .calc_accept    (calc_accept),
    .calc_slot      (calc_slot),
    .chain_request  (calc_mult.req_valid && calc_mult.rsp_valid),
    .mult_req_ready (calc_mult.req_ready),
    .insert_busy    (insert_busy),
    .insert_slot    (insert_slot),
    .insert_ram_en  (insert_ram_en),
    .close_rd_grant (close_rd_grant),
    .close_start    (close_start),
    .close_pick     (close_pick),
    .sum_valid      (summary.valid),
    .sum_ready      (summary.ready),
    .sum_data       (summary.data),
    .finish_returned(finish_returned),
    .finish_pending (finish_pending),
    .close_busy     (close_busy),
    .close_slot     (close_slot),
    .closing_mask   (closing_mask),
    .burst_counted  (close_done),
    .orphan_counted (take && !known),
    .cnt_event      (cnt_event)
);
