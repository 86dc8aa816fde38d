// Measurement admission

module swr_ingest_admit
  import swr_pkg::*;
  import swr_cfg_pkg::*;
#(
    parameter  int unsigned NUM_CHAINS = 4,
    parameter  int unsigned LOG2N_MAX  = 11,
    parameter  int unsigned BW_MAX     = 3,
    localparam int unsigned BEAT_W     = 2 * TONE_W,
    localparam int unsigned CAUSES     = MEAS_DROP_CAUSES
) (
    input logic        clk,
    input logic        rst_n,
    input ingest_cfg_t cfg,

    input logic                    tone_valid,
    input logic       [BEAT_W-1:0] tone_data,
    input tone_user_t              tone_user,
    input logic                    tone_last,

    input logic busy,
    input logic release_path,

    swr_ftab_meas_if.client ftab,

    output logic              backlog_valid,
    input  logic              backlog_ready,
    output logic [BEAT_W-1:0] backlog_data,
    output logic              side_valid,
    output logic              side_sat,

    output logic                          admit,
    output tag_t                          admit_tag,
    output bw_e                           admit_bw,
    output logic            [CHAIN_W-1:0] admit_chains_m1,
    output logic            [  MAP_W-1:0] admit_map,
    output logic signed     [ TOFF_W-1:0] admit_toff,
    output tone_map_cfg_t                 admit_desc,
    output logic                          abandon,
    output ingest_cnt_evt_t               cnt_event,

    // Descriptor read: asked at step 3 of the input delay, the word at step 4
    output logic                      desc_req,
    output logic          [MAP_W-1:0] desc_map,
    input  logic                      desc_valid,
    input  tone_map_cfg_t             desc_word
);

  localparam int unsigned COUNT_W = IDX_W + 1;
  localparam int unsigned GAP_W = 16;
  localparam int unsigned SIZE_W = 16;
  localparam int unsigned CODE_SPACE = 8192;
  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned DELAY = 4;

  // Drop counter index per cause
  localparam int unsigned CNT_BUSY = 0;
  localparam int unsigned CNT_NOEVT = 1;
  localparam int unsigned CNT_MAP = 2;
  localparam int unsigned CNT_SIZE = 3;
  localparam int unsigned CNT_OVFL = 4;
  localparam int unsigned CNT_COUNT = 5;
  localparam int unsigned CNT_INCMP = 6;

  typedef enum logic [1:0] {
    MODE_ADMIT   = 2'd0,
    MODE_DISCARD = 2'd1,
    MODE_IGNORE  = 2'd2
  } mode_e;

  typedef struct packed {
    tag_t tag;
    meas_status_e status;
  } mark_t;

  // Parameters of the entry as read for a beat
  typedef struct packed {
    logic failed;
    logic live;
    bw_e bw;
    logic [MAP_W-1:0] tone_map;
    logic [CHAIN_W-1:0] chains_m1;
    logic signed [TOFF_W-1:0] toff;
  } param_t;

  // Beat as kept in the input delay
  typedef struct packed {
    logic [BEAT_W-1:0] data;
    tone_user_t user;
    logic last;
  } beat_t;

  // Registered beat at the entry, step 0 of the input delay
  logic entry_valid;
  tag_t entry_tag;
  logic entry_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid <= 1'b0;
    end else begin
      entry_valid <= tone_valid;
    end
  end

  always_ff @(posedge clk) begin
    entry_tag  <= tone_user.tag;
    entry_last <= tone_last;
  end

  // Count idle cycles at the entry, and send the end of a long gap down the delay as a marker
  logic [GAP_W-1:0] idle;
  logic expire0;
  logic seen;
  logic gap_seen;
  logic after_last;
  tag_t last_tag;
  logic need0;

  assign expire0 = !entry_valid && (cfg.gap_limit != '0) && (idle + 1'b1 >= cfg.gap_limit);
  assign need0   = entry_valid && (!seen || gap_seen || (entry_tag != last_tag));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle       <= '0;
      seen       <= 1'b0;
      gap_seen   <= 1'b0;
      after_last <= 1'b0;
    end else if (entry_valid) begin
      idle       <= '0;
      seen       <= 1'b1;
      gap_seen   <= 1'b0;
      after_last <= entry_last;
    end else begin
      idle <= (idle == '1) ? idle : idle + 1'b1;
      if (expire0) begin
        gap_seen <= 1'b1;
      end
    end
  end

  // Move the flags through four more steps
  logic [DELAY:1] step_valid;
  logic [DELAY:1] step_expire;
  tag_t step1_tag;
  logic pending1;
  logic late2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_valid  <= '0;
      step_expire <= '0;
    end else begin
      step_valid  <= {step_valid[DELAY-1:1], entry_valid};
      step_expire <= {step_expire[DELAY-1:1], expire0};
    end
  end

  // Keep the last tag without reset, read only once a beat was seen
  always_ff @(posedge clk) begin
    step1_tag <= entry_tag;
    if (entry_valid) begin
      last_tag <= entry_tag;
    end
  end

  // Keep the beats in a register file written at the port and read four cycles later, so the
  // word reaches its read data at step 4. The read address is the write address four places on.
  localparam int unsigned DELAY_SLOTS = 8;
  localparam int unsigned DELAY_AW = $clog2(DELAY_SLOTS);

  logic [DELAY_AW-1:0] write_slot;
  logic [DELAY_AW-1:0] read_slot;
  beat_t arriving;
  beat_t delayed;

  assign arriving = '{data: tone_data, user: tone_user, last: tone_last};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_slot <= '0;
    end else begin
      write_slot <= write_slot + 1'b1;
    end
  end

  assign read_slot = write_slot + DELAY_AW'(DELAY);

  swr_ram_1r1w #(
      .DEPTH(DELAY_SLOTS),
      .WIDTH($bits(beat_t)),
      .MACRO(1'b1)
  ) u_delay (
      .clk  (clk),
      .re   (step_valid[DELAY-1]),
      .raddr(read_slot),
      .rdata(delayed),
      .we   (tone_valid),
      .waddr(write_slot),
      .wdata(arriving),
      .wmask('1)
  );

  // Read the entry's parameters at step 0, or at step 1 when the port was taken, the
  // older beat first
  logic ask0;
  logic early1;
  logic retry_failed;
  assign ftab.param_req = pending1 || need0;
  assign ftab.param_tag = pending1 ? step1_tag : entry_tag;
  assign retry_failed = pending1 && !ftab.param_gnt;
  assign ask0 = need0 || (entry_valid && after_last);

  // Keep the parameters of the newest beat at or past each step. A beat that was not read has
  // the tag of the beat before it and takes its parameters.
  param_t read_param;
  param_t param2;
  param_t param3;
  param_t param4;
  param_t current2;
  logic   ask1;
  logic   ask2;
  logic   ask3;

  assign read_param = '{
          failed: 1'b0,
          live: ftab.param_live,
          bw: ftab.param_bw,
          tone_map: ftab.param_map,
          chains_m1: ftab.param_chains_m1,
          toff: ftab.param_toff
      };
  assign current2 = late2 ? read_param : param2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending1 <= 1'b0;
      early1   <= 1'b0;
      late2    <= 1'b0;
      ask1     <= 1'b0;
      ask2     <= 1'b0;
      ask3     <= 1'b0;
    end else begin
      pending1 <= need0 && !(ftab.param_gnt && !pending1);
      early1   <= need0 && ftab.param_gnt && !pending1;
      late2    <= pending1 && ftab.param_gnt;
      ask1     <= ask0;
      ask2     <= ask1;
      ask3     <= ask2;
    end
  end

  always_ff @(posedge clk) begin
    if (retry_failed) begin
      param2 <= '{failed: 1'b1, live: 1'b0, bw: BW_20, tone_map: '0, chains_m1: '0, toff: '0};
    end else if (early1 || late2) begin
      param2 <= read_param;
    end
    if (step_valid[2]) begin
      param3 <= current2;
    end
    if (step_valid[3]) begin
      param4 <= param3;
    end
  end

  // Ask for the descriptor of a beat that may start a measurement, one cycle ahead of the
  // decision. An entry that was not live may hold a word never written, so its map is not
  // used as an index.
  assign desc_req = step_valid[3] && ask3 && param3.live;
  assign desc_map = param3.tone_map;

  // Decide each beat at the end of the delay
  logic beat_valid;
  logic beat_expire;
  logic [BEAT_W-1:0] beat_data;
  tone_user_t beat_user;
  logic beat_last;
  assign beat_valid  = step_valid[DELAY];
  assign beat_expire = step_expire[DELAY];
  assign beat_data   = delayed.data;
  assign beat_user   = delayed.user;
  assign beat_last   = delayed.last;

  // Open measurement
  logic open;
  mode_e mode;
  tag_t open_tag;
  logic chains_known;
  logic [CHAIN_W-1:0] chains_m1;
  logic [CHAIN_W-1:0] expect_chain;
  logic [COUNT_W-1:0] beat_count;
  logic [COUNT_W-1:0] tone_count;
  logic chain_sat;

  // Check the descriptor as it arrives
  logic map_bad;
  logic size_bad;

  function automatic logic descriptor_bad(tone_map_cfg_t map);
    logic [SIZE_W-1:0] size;
    logic [SIZE_W-1:0] map_end;
    size = SIZE_W'(1) << map.log2n;
    map_end = SIZE_W'({map.base[TONE_CODE_AW-1:4], 4'b0000}) + size;
    return !map.valid || (map.log2n < LOG2N_W'(MIN_LOG2N)) ||
        (map.log2n > LOG2N_W'(MAX_LOG2N)) || (map.tone_count == '0) ||
        (SIZE_W'(map.tone_count) > size) || ({map.taper_len, 1'b0} > map.tone_count) ||
        (map_end > SIZE_W'(CODE_SPACE));
  endfunction

  assign ftab.lookup_tag = beat_user.tag;
  assign map_bad = descriptor_bad(desc_word);

  // The chain and bandwidth checks are constant in the full build
  /* verilator lint_off CMPCONST */
  assign size_bad = (desc_word.log2n > LOG2N_W'(LOG2N_MAX)) ||
      (32'(param4.chains_m1) >= NUM_CHAINS) || (32'(param4.bw) > BW_MAX);
  /* verilator lint_on CMPCONST */

  logic first;
  logic open_next;
  mode_e mode_next;
  tag_t open_tag_next;
  logic chains_known_next;
  logic [CHAIN_W-1:0] chains_m1_next;
  logic [CHAIN_W-1:0] expect_next;
  logic [COUNT_W-1:0] count_next;
  logic [COUNT_W-1:0] tones_next;
  logic chain_sat_next;
  logic push;
  logic side_push;
  logic side_push_sat;
  logic admit_now;
  logic abandon_now;
  logic [CAUSES-1:0] count_inc;
  mark_t mark_a;
  mark_t mark_b;
  logic mark_a_valid;
  logic mark_b_valid;

  function automatic logic count_bad(logic [CHAIN_W-1:0] want, logic [COUNT_W-1:0] seen_count,
                                     logic [COUNT_W-1:0] tones, chain_t chain, logic last);
    return (chain != want) || (seen_count >= tones) || (last && (seen_count + 1'b1 != tones));
  endfunction

  always_comb begin
    first = beat_valid && (!open || (beat_user.tag != open_tag));
    open_next = open;
    mode_next = mode;
    open_tag_next = open_tag;
    chains_known_next = chains_known;
    chains_m1_next = chains_m1;
    expect_next = expect_chain;
    count_next = beat_count;
    tones_next = tone_count;
    chain_sat_next = chain_sat;
    push = 1'b0;
    side_push = 1'b0;
    side_push_sat = 1'b0;
    admit_now = 1'b0;
    abandon_now = 1'b0;
    count_inc = '0;
    mark_a = '{tag: open_tag, status: MEAS_NONE};
    mark_b = '{tag: beat_user.tag, status: MEAS_NONE};
    mark_a_valid = 1'b0;
    mark_b_valid = 1'b0;

    // Continue the open measurement
    if (open && !first) begin
      if (beat_valid) begin
        if (mode == MODE_ADMIT) begin
          if (count_bad(expect_chain, beat_count, tone_count, beat_user.chain, beat_last)) begin
            abandon_now = 1'b1;
            mark_a.status = MEAS_DROP_COUNT;
            count_inc[CNT_COUNT] = 1'b1;
          end else if (!backlog_ready) begin
            abandon_now = 1'b1;
            mark_a.status = MEAS_DROP_OVFL;
            count_inc[CNT_OVFL] = 1'b1;
          end else begin
            push = 1'b1;
            count_next = beat_count + 1'b1;
            chain_sat_next = chain_sat || beat_user.sat;
            if (beat_last) begin
              side_push = 1'b1;
              side_push_sat = chain_sat || beat_user.sat;
              chain_sat_next = 1'b0;
              count_next = '0;
              expect_next = expect_chain + 1'b1;
              if (beat_user.chain == chains_m1) begin
                open_next = 1'b0;
              end
            end
          end
          mark_a_valid = abandon_now;
        end else if (chains_known && beat_last && (beat_user.chain == chains_m1)) begin
          open_next = 1'b0;
        end
      end else if (beat_expire) begin
        if (mode == MODE_ADMIT) begin
          abandon_now = 1'b1;
          mark_a_valid = 1'b1;
          mark_a.status = MEAS_DROP_INCMP;
          count_inc[CNT_INCMP] = 1'b1;
        end
        open_next = 1'b0;
      end
    end

    // Start a measurement on its first beat
    if (first) begin
      if (open && (mode == MODE_ADMIT)) begin
        abandon_now = 1'b1;
        mark_a_valid = 1'b1;
        mark_a.status = MEAS_DROP_INCMP;
        count_inc[CNT_INCMP] = 1'b1;
      end
      open_next = 1'b1;
      open_tag_next = beat_user.tag;
      mode_next = MODE_DISCARD;
      chains_known_next = 1'b0;
      if (!cfg.enable) begin
        mode_next = MODE_IGNORE;
      end else if (!ftab.lookup_hit || (!param4.failed && !param4.live)) begin
        count_inc[CNT_NOEVT] = 1'b1;
      end else begin
        mark_b_valid = 1'b1;
        chains_known_next = !param4.failed;
        chains_m1_next = param4.chains_m1;
        if (busy || abandon_now || param4.failed || !desc_valid) begin
          mark_b.status = MEAS_DROP_BUSY;
          count_inc[CNT_BUSY] = 1'b1;
        end else if (map_bad) begin
          mark_b.status = MEAS_DROP_MAP;
          count_inc[CNT_MAP] = 1'b1;
        end else if (size_bad) begin
          mark_b.status = MEAS_DROP_SIZE;
          count_inc[CNT_SIZE] = 1'b1;
        end else if (beat_user.chain != '0) begin
          mark_b.status = MEAS_DROP_COUNT;
          count_inc[CNT_COUNT] = 1'b1;
        end else begin
          // Admit, then check the first beat like any other
          mark_a = '{tag: beat_user.tag, status: MEAS_PENDING};
          mark_a_valid = 1'b1;
          mark_b_valid = 1'b0;
          tones_next = desc_word.tone_count;
          if (beat_last && (desc_word.tone_count != COUNT_W'(1))) begin
            abandon_now = 1'b1;
            mark_b_valid = 1'b1;
            mark_b.status = MEAS_DROP_COUNT;
            count_inc[CNT_COUNT] = 1'b1;
          end else if (!backlog_ready) begin
            abandon_now = 1'b1;
            mark_b_valid = 1'b1;
            mark_b.status = MEAS_DROP_OVFL;
            count_inc[CNT_OVFL] = 1'b1;
          end else begin
            admit_now = 1'b1;
            mode_next = MODE_ADMIT;
            push = 1'b1;
            count_next = COUNT_W'(1);
            expect_next = '0;
            chain_sat_next = beat_user.sat;
            if (beat_last) begin
              side_push = 1'b1;
              side_push_sat = beat_user.sat;
              chain_sat_next = 1'b0;
              count_next = '0;
              expect_next = CHAIN_W'(1);
              if (param4.chains_m1 == '0) begin
                open_next = 1'b0;
              end
            end
          end
        end
      end
    end

    // An abandoned measurement discards the rest of its beats
    if (abandon_now && !first) begin
      mode_next = MODE_DISCARD;
      chains_known_next = 1'b1;
    end

    // The result closes the admitted measurement
    if (release_path && open_next && (mode_next == MODE_ADMIT)) begin
      open_next = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open         <= 1'b0;
      mode         <= MODE_IGNORE;
      chains_known <= 1'b0;
      chain_sat    <= 1'b0;
      abandon      <= 1'b0;
    end else begin
      open         <= open_next;
      mode         <= mode_next;
      chains_known <= chains_known_next;
      chain_sat    <= chain_sat_next;
      abandon      <= abandon_now;
    end
  end

  // Keep the open measurement's fields without reset, read only while it is open
  always_ff @(posedge clk) begin
    open_tag     <= open_tag_next;
    chains_m1    <= chains_m1_next;
    expect_chain <= expect_next;
    beat_count   <= count_next;
    tone_count   <= tones_next;
  end

  // Hand beats and chain flags to the path
  assign backlog_valid   = push;
  assign backlog_data    = beat_data;
  assign side_valid      = side_push;
  assign side_sat        = side_push_sat;
  assign admit           = admit_now;
  assign admit_tag       = beat_user.tag;
  assign admit_bw        = param4.bw;
  assign admit_map       = param4.tone_map;
  assign admit_chains_m1 = param4.chains_m1;
  assign admit_toff      = param4.toff;
  assign admit_desc      = desc_word;

  // Signal drops to the counter file a cycle later, which keeps the host's pending counts off
  // the admission decision
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cnt_event.drop <= '0;
    end else begin
      cnt_event.drop <= count_inc;
    end
  end

  // Queue the marks, up to two per cycle
  localparam int unsigned QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned QUEUE_LEVEL_W = $clog2(QUEUE_DEPTH + 1);

  mark_t queue[QUEUE_DEPTH];
  logic [QUEUE_PTR_W-1:0] queue_head;
  logic [QUEUE_LEVEL_W-1:0] queue_level;
  logic queue_pop;
  logic [1:0] mark_count;
  logic [QUEUE_LEVEL_W-1:0] queue_free;
  logic [1:0] mark_taken;
  mark_t first_mark;
  mark_t second_mark;

  always_comb begin
    queue_pop   = (queue_level != '0);
    mark_count  = 2'(mark_a_valid) + 2'(mark_b_valid);
    first_mark  = mark_a_valid ? mark_a : mark_b;
    second_mark = mark_b;
    queue_free  = QUEUE_LEVEL_W'(QUEUE_DEPTH) - queue_level + QUEUE_LEVEL_W'(queue_pop);
    mark_taken  = (QUEUE_LEVEL_W'(mark_count) <= queue_free) ? mark_count : 2'(queue_free);
  end

  // Signal lost marks a cycle later, one pulse bit for each, which keeps the counter file off
  // the frame-table lookup
  logic [1:0] marks_lost;

  assign marks_lost = mark_count - mark_taken;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_head          <= '0;
      queue_level         <= '0;
      cnt_event.mark_lost <= '0;
    end else begin
      queue_head          <= queue_head + QUEUE_PTR_W'(queue_pop);
      queue_level         <= queue_level - QUEUE_LEVEL_W'(queue_pop) + QUEUE_LEVEL_W'(mark_taken);
      cnt_event.mark_lost <= {marks_lost == 2'd2, marks_lost != 2'd0};
    end
  end

  always_ff @(posedge clk) begin
    logic [QUEUE_PTR_W-1:0] tail;
    tail = queue_head + QUEUE_PTR_W'(queue_level);
    if (mark_taken != '0) begin
      queue[tail] <= first_mark;
    end
    if (mark_taken == 2'd2) begin
      queue[tail+1'b1] <= second_mark;
    end
  end

  assign ftab.mark_valid  = (queue_level != '0);
  assign ftab.mark_tag    = queue[queue_head].tag;
  assign ftab.mark_status = queue[queue_head].status;

endmodule
