// Matcher stage 2 slot reads and choice

module swr_matcher_view
  import swr_pkg::*;
  import swr_matcher_pkg::*;
#(
    parameter bit HAS_INITIATOR = 1
) (
    input logic valid,
    input logic [1:0] phase,
    /* verilator lint_off UNUSEDSIGNAL */  // each input gives only the fields that choose slots
    input cmd_t command,
    input entry_t entry,
    input logic open_retry,
    input alloc_t alloc,
    input mslot_t [XCHG_SLOTS-1:0] slot_q,
    input mburst_t burst_in,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic x_ok,
    output logic r0_ok,
    output logic r1_ok,
    output logic b_ok,
    output mslot_t view,
    output mslot_t owner,
    output mslot_t lane0,
    output mslot_t lane1,
    output mslot_t late,
    output logic x_fits,
    output logic x_token_hit,
    output logic view_partner_free,
    output logic txd_hit0,
    output logic txd_hit1,
    output logic follow_hit0,
    output logic follow_hit1,
    output logic late_report,
    output logic lane0_token_hit,
    output logic lane1_token_hit,
    output logic lane_free,
    output logic drop_older,
    output logic [XCHG_SLOTS-1:0] lanes_hot,
    output logic [EARLY_ACKS-1:0] ack_hit,
    output slot_t pick,
    output logic [XCHG_SLOTS-1:0] pick_hot,
    output logic pick_write
);

  slot_t x;
  slot_t r0;
  slot_t r1;
  slot_t primary;
  slot_t partner;
  logic [XCHG_SLOTS-1:0] x_hot;
  logic [XCHG_SLOTS-1:0] r0_hot;
  logic [XCHG_SLOTS-1:0] r1_hot;
  logic [XCHG_SLOTS-1:0] primary_hot;
  logic [XCHG_SLOTS-1:0] partner_hot;
  logic [XCHG_SLOTS-1:0] command_hot;
  logic [XCHG_SLOTS-1:0] view_hot;
  logic [XCHG_SLOTS-1:0] free;
  logic owner_partner_free;
  logic keep_owner;
  logic [XCHG_SLOTS-1:0] token_match;
  logic [XCHG_SLOTS-1:0] follow_match;
  logic [XCHG_SLOTS-1:0] txd_open;
  logic [XCHG_SLOTS-1:0] follow_open;
  logic [XCHG_SLOTS-1:0] in_report;

  assign x = entry.xslot;
  assign r0 = entry.rslot0;
  assign r1 = entry.rslot1;
  assign primary = entry.bslot;

  // Read a slot through a one-hot choice
  function automatic mslot_t read_slot(logic [XCHG_SLOTS-1:0] choice);
    mslot_t value;
    value = '0;
    for (int i = 0; i < XCHG_SLOTS; i++) begin
      if (choice[i]) begin
        value = value | slot_q[i];
      end
    end
    return value;
  endfunction

  // Mark the free slots
  always_comb begin
    for (int i = 0; i < XCHG_SLOTS; i++) begin
      free[i] = slot_q[i].xstate == XS_FREE;
    end
  end

  // Decode the table word's slots
  assign x_hot = hot(x);
  assign r0_hot = hot(r0);
  assign r1_hot = hot(r1);
  assign primary_hot = hot(primary);
  assign command_hot = hot(command.slot);

  // Trust the table word's slots without a session compare
  // A reference leaves the word in the step that ends its slot, so a named slot is
  // always a live slot of the command's session (the checker asserts it).
  assign x_ok = entry.xv;
  assign r0_ok = entry.rv0;
  assign r1_ok = entry.rv1;
  assign b_ok = entry.bv && owner.primary;

  // Read the slots the table word names, each through its own decode. These use
  // always_comb because read_slot reads slot_q, which is not its argument.
  always_comb owner = read_slot(primary_hot);
  always_comb lane0 = read_slot(r0_hot);
  always_comb lane1 = read_slot(r1_hot);
  assign partner = owner.partner;
  assign partner_hot = hot(owner.partner);

  // Compare every slot with the command before the table word chooses one
  // The compares run beside the slot decode rather than after the slot multiplexer, which
  // keeps the lane decisions and the stalled word off the stage's longest path.
  always_comb begin
    for (int i = 0; i < XCHG_SLOTS; i++) begin
      token_match[i] = slot_q[i].token == command.token;
      follow_match[i] = slot_q[i].token == command.fu_token;
      txd_open[i] = slot_q[i].xstate == XS_WAIT && !slot_q[i].txd_seen;
      follow_open[i] = (slot_q[i].xstate == XS_WAIT || slot_q[i].xstate == XS_REPORT) &&
          !slot_q[i].report_seen;
      in_report[i] = slot_q[i].xstate == XS_REPORT;
    end
  end

  // Find the kept acknowledgment of a frame that opens
  always_comb begin
    for (int e = 0; e < EARLY_ACKS; e++) begin
      ack_hit[e] = burst_in.ack_valid[e] && burst_in.ack_token[e] == command.token;
    end
  end

  // Find the report lanes that a TX-done or a follow-up fits
  assign lane0_token_hit = |(r0_hot & token_match);
  assign lane1_token_hit = |(r1_hot & token_match);
  assign txd_hit0 = entry.rv0 && |(r0_hot & token_match & txd_open);
  assign txd_hit1 = entry.rv1 && |(r1_hot & token_match & txd_open);
  assign follow_hit0 = entry.rv0 && |(r0_hot & follow_match & follow_open);
  assign follow_hit1 = entry.rv1 && |(r1_hot & follow_match & follow_open);
  assign late_report = follow_hit0 ? |(r0_hot & in_report) : |(r1_hot & in_report);

  // Match the exchange slot, which the view reads for every command that asks
  assign x_token_hit = |(view_hot & token_match);
  assign x_fits = entry.xv && view.xstate == XS_WAIT && x_token_hit && !view.txd_seen;

  // Read the partner's free state through the slot that names it
  assign owner_partner_free = free[owner.partner];
  assign view_partner_free = free[view.partner];

  // Choose the lane a new exchange takes, the primary when both are free
  // A free lane holds no open exchange, and an ended one is not free until it retires.
  assign keep_owner = |(primary_hot & free);
  assign lane_free = keep_owner || owner_partner_free;
  assign lanes_hot = primary_hot | partner_hot;

  // End the older of two open exchanges only while its follow-up has not arrived
  assign drop_older = entry.rv0 && entry.rv1 && !lane0.report_seen;

  // Choose the slot that the early fields of the command name
  always_comb begin
    view_hot = x_hot;
    case (command.kind)
      CMD_EVAL, CMD_SWEEP: begin
        view_hot = command_hot;
      end
      CMD_ABORT: begin
        case (phase)
          STEP_EXCHANGE: view_hot = x_hot;
          STEP_LANE0: view_hot = r0_hot;
          STEP_LANE1: view_hot = r1_hot;
          default: view_hot = primary_hot;
        endcase
      end
      CMD_CLOSE: begin
        view_hot = primary_hot;
      end
      default: begin
      end
    endcase
  end

  always_comb view = read_slot(view_hot);

  // A report lane that a TX-done or a follow-up hit, the first lane when both hit
  always_comb begin
    if (command.kind == CMD_TXD) begin
      late = txd_hit0 ? lane0 : lane1;
    end else begin
      late = follow_hit0 ? lane0 : lane1;
    end
  end

  // Choose the one slot this step may write
  // The choice is kept one-hot as well, from decoded table fields, so that the late hit
  // and lane decisions only steer the slot multiplexers and not their address decode.
  always_comb begin
    pick = x;
    pick_hot = x_hot;
    pick_write = 1'b0;
    if (valid) begin
      case (command.kind)
        CMD_OPEN: begin
          pick_write = 1'b1;
          if (!open_retry) begin
            pick = (phase == STEP_SECONDARY) ? alloc.second : alloc.first;
            pick_hot = hot(pick);
          end
        end
        CMD_TXD: begin
          if (command.event_kind[0] == TXK_FRAME) begin
            pick_write = 1'b1;
          end else begin
            pick = txd_hit0 ? r0 : txd_hit1 ? r1 : primary;
            pick_hot = txd_hit0 ? r0_hot : txd_hit1 ? r1_hot : primary_hot;
            pick_write = HAS_INITIATOR;
          end
        end
        CMD_RX: begin
          pick_write = 1'b1;
          if (command.event_kind != RXK_RESPONSE) begin
            pick_write = HAS_INITIATOR;
            if (command.fu_valid && phase == STEP_FOLLOW) begin
              pick = follow_hit0 ? r0 : r1;
              pick_hot = follow_hit0 ? r0_hot : r1_hot;
            end else if (drop_older && phase != STEP_OPEN) begin
              pick = r0;
              pick_hot = r0_hot;
            end else begin
              pick = keep_owner ? primary : partner;
              pick_hot = keep_owner ? primary_hot : partner_hot;
            end
          end
        end
        CMD_EVAL, CMD_SWEEP: begin
          pick = command.slot;
          pick_hot = command_hot;
          pick_write = 1'b1;
        end
        CMD_ABORT: begin
          case (phase)
            STEP_EXCHANGE: begin
              pick = x;
              pick_hot = x_hot;
            end
            STEP_LANE0: begin
              pick = r0;
              pick_hot = r0_hot;
            end
            STEP_LANE1: begin
              pick = r1;
              pick_hot = r1_hot;
            end
            default: begin
              pick = primary;
              pick_hot = primary_hot;
            end
          endcase
          pick_write = 1'b1;
        end
        CMD_CLOSE: begin
          pick = primary;
          pick_hot = primary_hot;
          pick_write = 1'b1;
        end
        default: begin
        end
      endcase
    end
  end

endmodule
