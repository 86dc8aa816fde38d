// Matcher pipeline reads

module swr_matcher_pipe
  import swr_pkg::*;
  import swr_matcher_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Pass issued by stage 0
    input logic issue,
    input cmd_t issue_cmd,

    // Session table and slot store reads
    output logic table_re,
    output session_t table_session,
    input entry_t table_rdata,
    output logic store_re,
    output logic [STORE_AW-1:0] store_raddr,
    input logic [STORE_W-1:0] store_rdata,
    input logic [XCHG_SLOTS-1:0] present,

    // Pass in stages 1 and 2, and what stage 2 acts on
    output logic busy,
    output logic act,
    output cmd_t cmd,
    output entry_t entry,
    output srow_t row_a,
    output slot_t slot_a,
    output srow_t row_b,
    output slot_t slot_b,
    output burst_row0_t row0,
    output burst_row1_t row1
);

  typedef enum logic [2:0] {
    READ_NONE = 3'd0,
    READ_A    = 3'd1,
    READ_B    = 3'd2,
    READ_ROW0 = 3'd3,
    READ_ROW1 = 3'd4
  } read_e;

  logic valid_q;
  cmd_t cmd_q;
  logic [2:0] cycle_q;
  logic table_pending;
  read_e store_pending;
  entry_t entry_q;
  srow_t row_a_q;
  srow_t row_b_q;
  burst_row0_t row0_q;
  slot_t slot_a_q;
  slot_t slot_b_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the reads take only the pass and its names
  cmd_t now_cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [2:0] now_cycle;
  read_e store_target;
  slot_t read_slot;
  burst_t read_burst;
  entry_t entry_now;
  srow_t row_a_now;
  slot_t lane;

  assign now_cmd = issue ? issue_cmd : cmd_q;
  assign now_cycle = issue ? 3'd0 : cycle_q;

  // Take each read's data in the cycle it arrives, and keep it for the act
  assign entry_now = table_pending ? table_rdata : entry_q;
  assign row_a_now = (store_pending == READ_A) ? srow_t'(store_rdata) : row_a_q;

  assign entry = entry_now;
  assign row_a = row_a_now;
  assign row_b = (store_pending == READ_B) ? srow_t'(store_rdata) : row_b_q;
  assign row0 = (store_pending == READ_ROW0) ? burst_row0_t'(store_rdata[BURST_ROW0_W-1:0]) :
      row0_q;
  // Burst row 1 is always the last read of its pass and arrives in the act cycle
  assign row1 = burst_row1_t'(store_rdata[BURST_ROW1_W-1:0]);
  assign slot_a = slot_a_q;
  assign slot_b = slot_b_q;
  assign cmd = cmd_q;

  // Choose the lane of a peer frame: the primary when it holds no exchange, else the secondary
  assign lane = !present[entry_now.bslot] ? entry_now.bslot : cmd_q.slot;

  // Present the reads of the pass's cycle
  // A slot check reads its slot first and then the session row and burst row that the slot
  // names, and every other pass starts with the session row.
  always_comb begin
    table_re = 1'b0;
    table_session = now_cmd.session;
    store_target = READ_NONE;
    read_slot = now_cmd.slot;
    read_burst = entry_now.bidx;
    if (issue || valid_q) begin
      case (now_cycle)
        3'd0: begin
          if (slot_first(now_cmd.pass)) begin
            store_target = READ_A;
          end else begin
            table_re = 1'b1;
          end
        end
        3'd1: begin
          case (now_cmd.pass)
            PASS_EVENT, PASS_RESEND: begin
              store_target = READ_A;
              read_slot = entry_now.xslot;
            end
            PASS_REPORT, PASS_DROP: begin
              store_target = READ_A;
              read_slot = entry_now.rslot0;
            end
            PASS_LANE: begin
              store_target = READ_A;
              read_slot = lane;
            end
            PASS_ABORT: begin
              store_target = READ_A;
              case (now_cmd.step)
                2'd0: read_slot = entry_now.xslot;
                2'd1: read_slot = entry_now.rslot0;
                2'd2: read_slot = entry_now.rslot1;
                default: read_slot = entry_now.bslot;
              endcase
            end
            PASS_CHECK, PASS_SWEEP: begin
              table_re = 1'b1;
              table_session = row_a_now.session;
              store_target = READ_ROW0;
              read_burst = row_a_now.burst;
            end
            default: begin
            end
          endcase
        end
        3'd2: begin
          case (now_cmd.pass)
            PASS_REPORT: begin
              store_target = READ_B;
              read_slot = entry_now.rslot1;
            end
            PASS_RESEND, PASS_LANE: begin
              store_target = READ_ROW0;
            end
            default: begin
            end
          endcase
        end
        3'd3: begin
          case (now_cmd.pass)
            PASS_REPORT: store_target = READ_ROW0;
            PASS_LANE:   store_target = READ_ROW1;
            default: begin
            end
          endcase
        end
        3'd4: begin
          if (now_cmd.pass == PASS_REPORT) begin
            store_target = READ_ROW1;
          end
        end
        default: begin
        end
      endcase
    end
  end

  always_comb begin
    store_re = store_target != READ_NONE;
    case (store_target)
      READ_ROW0: store_raddr = burst_row(read_burst, 1'b0);
      READ_ROW1: store_raddr = burst_row(read_burst, 1'b1);
      default:   store_raddr = slot_row(read_slot);
    endcase
  end

  assign act  = valid_q && cycle_q == act_cycle(cmd_q.pass);
  assign busy = valid_q;

  // Move the pass through its cycles
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      cycle_q <= '0;
      table_pending <= 1'b0;
      store_pending <= READ_NONE;
    end else begin
      if (issue) begin
        valid_q <= 1'b1;
        cycle_q <= 3'd1;
      end else if (act) begin
        valid_q <= 1'b0;
      end else if (valid_q) begin
        cycle_q <= cycle_q + 1'b1;
      end
      table_pending <= table_re;
      store_pending <= store_target;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      cmd_q <= issue_cmd;
    end
    if (table_pending) begin
      entry_q <= table_rdata;
    end
    case (store_pending)
      READ_A: row_a_q <= srow_t'(store_rdata);
      READ_B: row_b_q <= srow_t'(store_rdata);
      READ_ROW0: row0_q <= burst_row0_t'(store_rdata[BURST_ROW0_W-1:0]);
      default: begin
      end
    endcase
    if (store_target == READ_A) begin
      slot_a_q <= read_slot;
    end
    if (store_target == READ_B) begin
      slot_b_q <= read_slot;
    end
  end

endmodule
