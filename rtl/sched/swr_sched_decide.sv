// Scheduler decisions

module swr_sched_decide
  import swr_pkg::*;
  import swr_sched_pkg::*;
#(
    parameter bit HAS_INITIATOR = 1
) (
    // Operation and the context just read
    input logic                          active,
    input sched_op_e                     op,
    input tick_t                         now,
    input sess_state_t                   st_rd,
    input sess_cfg_t                     cfg_rd,
    input logic                          walk_due,
    input gen_t                          out_gen,
    input outcome_e                      out_kind,
    input win_op_e                       win_op,
    input logic         [WORD_SEL_W-1:0] win_word,
    input logic                          win_sess_ok,
    input sess_action_e                  win_action,
    input logic         [          31:0] win_wdata,
    input logic                          avg_claim_ready,
    input logic         [AVG_SLOT_W-1:0] avg_claim_slot,

    // Decision
    output logic                      is_init,
    output sess_state_t               st_new,
    output sess_cfg_t                 cfg_new,
    output logic                      dec_unlink,
    output logic                      dec_link,
    output tick_t                     dec_link_delta,
    output logic                      dec_push_disp,
    output logic                      dec_push_close,
    output logic                      dec_out_ready,
    output logic                      dec_claim,
    output logic                      dec_free,
    output logic                      dec_ack,
    output logic                      dec_err,
    output logic                      dec_abort,
    output logic                      dec_load
);

  tick_t elapsed;
  tick_t spacing_delta;
  tick_t period_delta;
  tick_t deadline_delta;
  logic duration_hit;
  logic burst_over;
  logic [COUNT_W-1:0] count_inc;

  // Context arithmetic for the session being decided
  assign is_init = HAS_INITIATOR && (cfg_rd.role == ROLE_INITIATOR);
  assign elapsed = now - st_rd.burst_start;
  assign spacing_delta = (cfg_rd.min_spacing == '0) ? tick_t'(1) : tick_t'(cfg_rd.min_spacing);
  assign period_delta = (elapsed >= cfg_rd.burst_period) ? tick_t'(1) :
      cfg_rd.burst_period - elapsed;
  assign duration_hit = (cfg_rd.burst_duration != '0) &&
      (elapsed >= tick_t'(cfg_rd.burst_duration));
  assign deadline_delta = tick_t'(cfg_rd.burst_duration) - elapsed;
  assign burst_over = (cfg_rd.num_bursts != '0) && (st_rd.burst_seq >= 16'(cfg_rd.num_bursts));
  assign count_inc = (st_rd.count == '1) ? st_rd.count : st_rd.count + 1'b1;

  // Decide one operation on a context
  always_comb begin
    st_new = st_rd;
    cfg_new = cfg_rd;
    dec_unlink = 1'b0;
    dec_link = 1'b0;
    dec_link_delta = tick_t'(1);
    dec_push_disp = 1'b0;
    dec_push_close = 1'b0;
    dec_out_ready = 1'b0;
    dec_claim = 1'b0;
    dec_free = 1'b0;
    dec_ack = 1'b0;
    dec_err = 1'b0;
    dec_abort = 1'b0;
    dec_load = 1'b0;

    if (active) begin
      unique case (op)

        // Outcome from the matcher
        OP_OUT: begin
          dec_out_ready = 1'b1;
          if (out_gen == st_rd.gen) begin
            if (out_kind == OUT_RETRY && st_rd.state == SS_FLIGHT) begin
              st_new.retries_left = (st_rd.retries_left == '0) ? '0 : st_rd.retries_left - 1'b1;
              st_new.retry = 1'b1;
              st_new.state = SS_WAIT;
              st_new.linked = 1'b1;
              dec_link = 1'b1;
              dec_link_delta = spacing_delta;
            end else if (out_kind == OUT_NEXT && !is_init && st_rd.state == SS_FLIGHT) begin
              st_new.count = count_inc;
              st_new.retry = 1'b0;
              st_new.retries_left = cfg_rd.retry_limit;
              if (count_inc >= cfg_rd.exchanges || duration_hit) begin
                st_new.count = '0;
                if (burst_over) begin
                  st_new.state  = SS_IDLE;
                  st_new.linked = 1'b0;
                end else begin
                  st_new.state = SS_WAIT;
                  st_new.linked = 1'b1;
                  dec_link = 1'b1;
                  dec_link_delta = period_delta;
                end
              end else begin
                st_new.state = SS_WAIT;
                st_new.linked = 1'b1;
                dec_link = 1'b1;
                dec_link_delta = spacing_delta;
              end
            end else if (out_kind == OUT_NEXT && is_init &&
                         (st_rd.state == SS_FLIGHT || st_rd.state == SS_LIVE)) begin
              st_new.count = count_inc;
              st_new.retry = 1'b0;
              st_new.retries_left = cfg_rd.retry_limit;
              if (count_inc >= cfg_rd.exchanges || duration_hit) begin
                st_new.state = SS_CLOSE;
                st_new.linked = 1'b0;
                dec_unlink = st_rd.linked;
                dec_push_close = 1'b1;
              end else begin
                st_new.state = SS_LIVE;
                if (!st_rd.linked && cfg_rd.burst_duration != '0) begin
                  st_new.linked = 1'b1;
                  dec_link = 1'b1;
                  dec_link_delta = deadline_delta;
                end
              end
            end else if (out_kind == OUT_NEXT && is_init && st_rd.state == SS_CLOSE) begin
              st_new.count = count_inc;
            end else if (out_kind == OUT_BURST_END && is_init &&
                         (st_rd.state == SS_FLIGHT || st_rd.state == SS_LIVE ||
                          st_rd.state == SS_CLOSE)) begin
              dec_unlink = st_rd.linked;
              st_new.count = '0;
              st_new.retry = 1'b0;
              st_new.retries_left = cfg_rd.retry_limit;
              if (burst_over) begin
                st_new.state  = SS_IDLE;
                st_new.linked = 1'b0;
              end else begin
                st_new.state = SS_WAIT;
                st_new.linked = 1'b1;
                dec_link = 1'b1;
                dec_link_delta = period_delta;
              end
            end
          end
        end

        // Host window request
        OP_HOST: begin
          dec_ack = 1'b1;
          if (!win_sess_ok) begin
            dec_err = 1'b1;
          end else begin
            unique case (win_op)
              WIN_READ: ;
              WIN_WRITE: begin
                if (win_word < 3'd2 && (st_rd.state == SS_FREE || st_rd.state == SS_IDLE)) begin
                  if (win_word == 3'd0) begin
                    cfg_new[31:0] = win_wdata;
                  end else begin
                    cfg_new[63:32] = win_wdata;
                  end
                  st_new.state = SS_IDLE;
                end else begin
                  dec_err = 1'b1;
                end
              end
              WIN_ACTION: begin
                unique case (win_action)
                  ACT_START: begin
                    // A burst of no exchange or of more than the averaging slot holds is
                    // refused, because its result space would wrap in the reservation
                    if (st_rd.state == SS_IDLE && cfg_rd.exchanges != '0 &&
                        cfg_rd.exchanges <= COUNT_W'(AVG_DEPTH) &&
                        (HAS_INITIATOR || cfg_rd.role == ROLE_RESPONDER)) begin
                      st_new.state = SS_WAIT;
                      st_new.linked = 1'b1;
                      st_new.count = '0;
                      st_new.burst_seq = '0;
                      st_new.retry = 1'b0;
                      st_new.retries_left = cfg_rd.retry_limit;
                      dec_link = 1'b1;
                      dec_link_delta = (cfg_rd.asap || cfg_rd.burst_period == '0) ?
                          tick_t'(1) : cfg_rd.burst_period;
                    end else begin
                      dec_err = 1'b1;
                    end
                  end
                  ACT_ABORT, ACT_DELETE: begin
                    dec_ack = 1'b0;
                    dec_abort = 1'b1;
                    dec_unlink = st_rd.linked;
                    st_new.gen = st_rd.gen + 1'b1;
                    st_new.linked = 1'b0;
                    st_new.retry = 1'b0;
                    st_new.count = '0;
                    st_new.state = (win_action == ACT_DELETE || st_rd.state == SS_FREE) ?
                        SS_FREE : SS_IDLE;
                    dec_free = is_init && st_rd.state == SS_QUEUED && st_rd.count == '0 &&
                        !st_rd.retry;
                  end
                  default: dec_err = 1'b1;
                endcase
              end
              default:  dec_err = 1'b1;
            endcase
          end
        end

        // Queue head: drop an aborted entry or load the request
        OP_LOAD: begin
          if (st_rd.state != SS_QUEUED) begin
            st_new.queued = 1'b0;
          end else begin
            dec_load = 1'b1;
          end
        end

        // Wheel walk: handle a due session
        OP_WALK: begin
          if (walk_due) begin
            dec_unlink = 1'b1;
            st_new.linked = 1'b0;
            if (st_rd.state == SS_WAIT) begin
              if (st_rd.queued) begin
                st_new.linked = 1'b1;
                dec_link = 1'b1;
              end else if (is_init && st_rd.count == '0 && !st_rd.retry) begin
                dec_claim = 1'b1;
                if (avg_claim_ready) begin
                  st_new.avg_slot = avg_claim_slot;
                  st_new.state = SS_QUEUED;
                  st_new.queued = 1'b1;
                  dec_push_disp = 1'b1;
                end else begin
                  st_new.linked = 1'b1;
                  dec_link = 1'b1;
                end
              end else begin
                st_new.state  = SS_QUEUED;
                st_new.queued = 1'b1;
                dec_push_disp = 1'b1;
              end
            end else if (st_rd.state == SS_LIVE) begin
              st_new.state   = SS_CLOSE;
              dec_push_close = 1'b1;
            end
          end
        end

        default: ;
      endcase
    end
  end

endmodule
