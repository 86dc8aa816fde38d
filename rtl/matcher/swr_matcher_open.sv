// Matcher open and re-send passes

module swr_matcher_open
  import swr_pkg::*;
  import swr_matcher_pkg::*;
#(
    parameter bit HAS_INITIATOR = 1
) (
    input pass_e pass,
    input entry_t entry,
    input srow_t row_a,
    input slot_t slot_a,
    input logic request,
    input mburst_t burst_in,
    /* verilator lint_off UNUSEDSIGNAL */  // burst_seq and the averaging slot go to the data words
    input open_cmd_t open_in,
    /* verilator lint_on UNUSEDSIGNAL */
    input alloc_t alloc,
    input logic [STAMP_W-1:0] xchg_tick,
    output open_take_t take,
    output mburst_t burst
);

  // Decide an open pass
  always_comb begin
    take = '0;
    take.target = slot_a;
    take.row = row_a;
    take.word = entry;
    take.burst_index = entry.bidx;
    burst = burst_in;
    take.done = 1'b1;
    case (pass)
      PASS_OPEN: begin
        if (open_in.role == ROLE_RESPONDER) begin
          if (!alloc.one_free) begin
            drop_open();
          end else begin
            allocate(alloc.first, 1'b0);
            take.busy_set = hot(alloc.first);
            name_exchange(1'b0);
          end
        end else if (!HAS_INITIATOR || !alloc.two_free || !alloc.burst_free) begin
          drop_open();
        end else begin
          // The primary first, then its partner in the next pass
          allocate(alloc.first, 1'b1);
          open_burst();
          take.done  = 1'b0;
          take.chain = 1'b1;
        end
      end
      PASS_SECOND: begin
        allocate_secondary();
        take.busy_set = hot(alloc.first) | hot(alloc.second);
        name_exchange(1'b1);
      end
      default: begin
        retarget();
      end
    endcase
  end

  // Count an open that finds nothing to take
  function automatic void drop_open();
    take.protocol = 1'b1;
    take.drop = 1'b1;
  endfunction

  // Write a new exchange, or a burst's primary, into the allocated slot
  function automatic void allocate(slot_t index, logic primary_slot);
    take.write = 1'b1;
    take.target = index;
    take.row = '0;
    take.row.xstate = XS_WAIT;
    take.row.partner = alloc.second;
    take.row.burst = alloc.burst;
    take.row.session = open_in.session;
    take.row.gen = open_in.gen;
    take.row.token = open_in.token;
    take.row.stamp = xchg_tick;
    take.put = '1;
    take.flag = '0;
    take.flag.role = open_in.role;
    take.flag.request = primary_slot;
    take.flag.primary = primary_slot;
    take.flag.member = primary_slot;
    take.flag.can_retry = open_in.can_retry;
    take.clear = 1'b1;
  endfunction

  // Write the burst's second lane, free until a peer frame takes it
  function automatic void allocate_secondary();
    take.write = 1'b1;
    take.target = alloc.second;
    take.row = '0;
    take.row.xstate = XS_FREE;
    take.row.partner = alloc.first;
    take.row.burst = alloc.burst;
    take.row.session = open_in.session;
    take.row.gen = open_in.gen;
    take.row.token = open_in.token;
    take.put = '1;
    take.flag = '0;
    take.flag.role = ROLE_INITIATOR;
    take.flag.member = 1'b1;
    take.clear = 1'b1;
  endfunction

  // Fill a free burst entry for the open
  function automatic void open_burst();
    take.burst_index = alloc.burst;
    take.burst_claim = 1'b1;
    take.burst_write = 1'b1;
    burst = '0;
    burst.used = 1'b1;
    burst.second = alloc.second;
    burst.limit = open_in.exchanges;
    burst.token = open_in.token;
    take.row0_write = 1'b1;
  endfunction

  // Name the new exchange, and a burst's primary, in the session's word
  function automatic void name_exchange(logic burst_open);
    if (take.word.xv) begin
      take.protocol = 1'b1;
    end
    take.word.xv = 1'b1;
    take.word.xslot = alloc.first;
    if (burst_open) begin
      take.word.bv = 1'b1;
      take.word.bslot = alloc.first;
      take.word.bidx = alloc.burst;
    end
  endfunction

  // Re-target the session's slot that waits for this retry
  function automatic void retarget();
    if (entry.xv && row_a.xstate == XS_RETRY) begin
      take.write = 1'b1;
      take.row.xstate = XS_WAIT;
      take.row.token = open_in.token;
      take.row.retries = row_a.retries + 1'b1;
      take.row.stamp = xchg_tick;
      take.put.can_retry = 1'b1;
      take.flag.can_retry = open_in.can_retry;
      take.put.txd_seen = 1'b1;
      take.put.rx_seen = 1'b1;
      take.clear = 1'b1;
      if (request) begin
        burst.token = open_in.token;
        take.row0_write = 1'b1;
      end
    end else begin
      drop_open();
    end
  endfunction

endmodule
