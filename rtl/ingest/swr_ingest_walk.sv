// Tone-map walk and replay sequencer

module swr_ingest_walk
  import swr_pkg::*;
  import swr_cfg_pkg::*;
#(
    localparam int unsigned ANGLE_W = 24
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic                        admit,
    input tag_t                        admit_tag,
    input bw_e                         admit_bw,
    input logic          [  MAP_W-1:0] admit_map,
    input logic          [CHAIN_W-1:0] admit_chains_m1,
    input logic signed   [ TOFF_W-1:0] admit_toff,
    /* verilator lint_off UNUSEDSIGNAL */  // the valid bit was checked at admission
    input tone_map_cfg_t               admit_desc,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic        backlog_valid,
    output logic        backlog_pop,
    input  logic [31:0] backlog_data,
    input  logic        side_valid,
    output logic        side_pop,
    input  logic        side_sat,

    swr_win_if.unit win,

    output logic               iss_valid,
    output logic               iss_zero,
    output logic               iss_record,
    output logic               iss_take,
    output logic [       31:0] iss_data,
    output logic [ANGLE_W-1:0] iss_phase,
    output logic [        7:0] iss_octant,
    output logic               iss_flat,
    output logic [ANGLE_W-1:0] iss_theta,
    output logic               rec_rd_en,
    output logic [  IDX_W-1:0] rec_rd_addr,

    output logic      block_start,
    output blk_info_t block_info,
    output logic      blk_sat_valid,
    output logic      blk_sat,
    input  logic      credit_ok,
    input  logic      block_idle,
    input  chain_t    best_chain,
    input  logic      best_sat,

    input  logic       replay_req_valid,
    input  logic [2:0] replay_req_pass,
    output logic       replay_req_ready,
    output logic       grant,
    output logic       busy
);

  localparam int unsigned COUNT_W = IDX_W + 1;
  localparam int unsigned WORD_AW = 9;
  localparam int unsigned WORDS = 512;
  localparam int unsigned FETCH_W = 8;
  localparam int unsigned STEP_W = 23;
  localparam int unsigned LAST_PASS = 7;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_STEP,
    ST_START,
    ST_WALK,
    ST_DRAIN,
    ST_CHAIN_WAIT,
    ST_ZOOM_IDLE,
    ST_ZOOM_START,
    ST_ZOOM_WALK,
    ST_ZOOM_WAIT,
    ST_FIT
  } state_e;

  state_e state;

  // Measurement parameters
  tag_t tag;
  bw_e bw;
  logic [MAP_W-1:0] tone_map;
  logic [LOG2N_W-1:0] log2n;
  logic [WORD_AW-1:0] base_word;
  logic [COUNT_W-1:0] tones;
  logic [IDX_W-1:0] taper;
  logic [COUNT_W-1:0] tail_start;
  logic [CHAIN_W-1:0] chains_m1;
  logic signed [TOFF_W-1:0] toff;
  logic [2:0] zoom_pass;

  // Walk position
  chain_t chain;
  logic [IDX_W-1:0] bin;
  logic [COUNT_W-1:0] taken;
  logic [ANGLE_W-1:0] psi;
  logic [7:0] psi_octant;
  logic [ANGLE_W-1:0] psi_step;
  logic [ANGLE_W-1:0] theta;
  logic taper_rise;
  logic taper_fall;
  logic [STEP_W-1:0] taper_step;
  logic [IDX_W-1:0] div_rem;
  logic [4:0] div_count;

  // Code words
  logic [FETCH_W-1:0] fetch_ptr;
  logic fetch_pending;
  logic [1:0] words_held;
  logic [31:0] word0;
  logic [31:0] word1;
  logic win_ack;
  logic win_err;
  logic win_read;

  // Derive sizes
  logic [IDX_W-1:0] last_bin_index;
  logic [FETCH_W-1:0] word_limit;
  assign last_bin_index = IDX_W'((1 << log2n) - 1);
  assign word_limit = FETCH_W'(1 << (log2n - 4'd4));

  // Share the code RAM between the walk and the window
  logic fetch_en;
  logic win_serve;
  logic win_ok;
  logic ram_en;
  logic ram_we;
  logic [WORD_AW-1:0] ram_addr;
  logic [31:0] ram_rdata;

  assign fetch_en = (state == ST_WALK) && (fetch_ptr != word_limit) &&
      ((3'(words_held) + 3'(fetch_pending)) < 3'd2);
  assign win_serve = !fetch_en && win.req && !win_ack;
  assign win_ok = ((win.op == WIN_READ) || (win.op == WIN_WRITE)) && (win.addr < 16'(WORDS));
  assign ram_en = fetch_en || (win_serve && win_ok);
  assign ram_we = !fetch_en && (win.op == WIN_WRITE);
  assign ram_addr = fetch_en ? base_word + WORD_AW'(fetch_ptr) : win.addr[WORD_AW-1:0];

  swr_ram_sp #(
      .DEPTH(WORDS),
      .WIDTH(32)
  ) u_codes (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(win.wdata),
      .rdata(ram_rdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      win_ack  <= 1'b0;
      win_err  <= 1'b0;
      win_read <= 1'b0;
    end else begin
      win_ack  <= win_serve;
      win_err  <= win_serve && !win_ok;
      win_read <= win_serve && win_ok && (win.op == WIN_READ);
    end
  end

  assign win.ack   = win_ack;
  assign win.err   = win_err;
  assign win.rdata = win_read ? ram_rdata : '0;

  // Decode the current code
  logic [1:0] code;
  logic beats_left;
  logic needs_beat;
  logic take;
  logic last_bin;
  logic walk_issue;
  logic zoom_issue;
  logic word_done;
  logic [COUNT_W-1:0] taken_next;

  assign code = word0[{bin[3:0], 1'b0}+:2];
  assign beats_left = (taken < tones);
  assign needs_beat = ((code == 2'd1) || (code == 2'd2)) && beats_left;
  assign take = (code == 2'd1) && beats_left;
  assign last_bin = (bin == last_bin_index);
  assign walk_issue = (state == ST_WALK) && (words_held != '0) && credit_ok &&
      (!needs_beat || backlog_valid);
  assign zoom_issue = (state == ST_ZOOM_WALK) && credit_ok;
  assign word_done = walk_issue && (bin[3:0] == 4'hF);
  assign taken_next = taken + 1'b1;

  // Issue one bin
  assign iss_valid = walk_issue || zoom_issue;
  assign iss_zero = !zoom_issue && !take;
  assign iss_record = zoom_issue;
  assign iss_take = walk_issue && take;
  assign iss_data = backlog_data;
  assign iss_phase = psi;
  assign iss_octant = psi_octant;
  assign iss_flat = zoom_issue || (taper == '0) ||
      ((taken >= COUNT_W'(taper)) && (taken < tail_start));
  assign iss_theta = theta;
  assign rec_rd_en = zoom_issue;
  assign rec_rd_addr = bin;

  assign backlog_pop = (walk_issue && needs_beat) ||
      ((state == ST_DRAIN) && backlog_valid && (taken != tones));
  assign side_pop = side_valid && !blk_sat_valid && (taken == tones) &&
      ((state == ST_WALK) || (state == ST_DRAIN) || (state == ST_CHAIN_WAIT));

  assign replay_req_ready = (state == ST_ZOOM_IDLE);
  assign grant = (state == ST_FIT);
  assign busy = (state != ST_IDLE);
  assign block_start = (state == ST_START) || (state == ST_ZOOM_START);

  // Phase of the first bin and step per bin
  logic [ANGLE_W-1:0] toff_wide;
  logic [ANGLE_W-1:0] zoom_wide;
  assign toff_wide = ANGLE_W'(toff);
  assign zoom_wide = ANGLE_W'(zoom_pass);

  // Shift in the next dividend bit, only the first one is set
  logic [IDX_W:0] div_shifted;
  logic div_fits;
  assign div_shifted = {div_rem, div_count == '0};
  assign div_fits = (div_shifted >= (IDX_W + 1)'(taper));

  // Sequence the path
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state         <= ST_IDLE;
      chain         <= '0;
      bin           <= '0;
      taken         <= '0;
      fetch_ptr     <= '0;
      fetch_pending <= 1'b0;
      words_held    <= '0;
      blk_sat_valid <= 1'b0;
      blk_sat       <= 1'b0;
      div_count     <= '0;
      zoom_pass     <= '0;
    end else begin
      unique case (state)
        ST_IDLE: begin
          if (admit) begin
            state     <= ST_STEP;
            chain     <= '0;
            div_count <= '0;
          end
        end

        // Divide 2^22 by the taper length, one quotient bit per cycle
        ST_STEP: begin
          if (taper == '0 || div_count == 5'(STEP_W - 1)) begin
            state <= ST_START;
          end
          div_count <= div_count + 1'b1;
        end

        ST_START: begin
          state         <= ST_WALK;
          bin           <= '0;
          taken         <= '0;
          fetch_ptr     <= '0;
          words_held    <= '0;
          blk_sat_valid <= 1'b0;
        end

        ST_WALK: begin
          if (walk_issue) begin
            bin <= bin + 1'b1;
            if (needs_beat) begin
              taken <= taken_next;
            end
            if (last_bin) begin
              state <= ((needs_beat ? taken_next : taken) < tones) ? ST_DRAIN : ST_CHAIN_WAIT;
            end
          end
        end

        ST_DRAIN: begin
          if (taken == tones) begin
            state <= ST_CHAIN_WAIT;
          end else if (backlog_valid) begin
            taken <= taken_next;
          end
        end

        ST_CHAIN_WAIT: begin
          if (block_idle) begin
            if (chain == chains_m1) begin
              state <= ST_ZOOM_IDLE;
            end else begin
              state <= ST_START;
              chain <= chain + 1'b1;
            end
          end
        end

        ST_ZOOM_IDLE: begin
          if (replay_req_valid) begin
            state     <= ST_ZOOM_START;
            zoom_pass <= replay_req_pass;
          end
        end

        ST_ZOOM_START: begin
          state         <= ST_ZOOM_WALK;
          bin           <= '0;
          blk_sat_valid <= 1'b1;
          blk_sat       <= best_sat;
        end

        ST_ZOOM_WALK: begin
          if (zoom_issue) begin
            bin <= bin + 1'b1;
            if (last_bin) begin
              state <= ST_ZOOM_WAIT;
            end
          end
        end

        ST_ZOOM_WAIT: begin
          if (block_idle) begin
            state <= (zoom_pass == 3'(LAST_PASS)) ? ST_FIT : ST_ZOOM_IDLE;
          end
        end

        // Lend the multiplier until the result releases the path
        ST_FIT: state <= ST_FIT;

        default: state <= ST_IDLE;
      endcase

      // Fetch code words two ahead
      if (fetch_en) begin
        fetch_ptr <= fetch_ptr + 1'b1;
      end
      fetch_pending <= fetch_en;
      if (state != ST_START) begin
        words_held <= words_held + 2'(fetch_pending) - 2'(word_done);
      end

      // Take the chain's saturation flag once all its beats are in
      if (side_pop) begin
        blk_sat_valid <= 1'b1;
        blk_sat       <= side_sat;
      end
    end
  end

  // Keep the two code words
  always_ff @(posedge clk) begin
    if (fetch_pending && !word_done) begin
      if (words_held == '0) begin
        word0 <= ram_rdata;
      end else begin
        word1 <= ram_rdata;
      end
    end else if (fetch_pending && word_done) begin
      if (words_held == 2'd1) begin
        word0 <= ram_rdata;
      end else begin
        word0 <= word1;
        word1 <= ram_rdata;
      end
    end else if (word_done) begin
      word0 <= word1;
    end
  end

  // Latch the measurement and form the quotient
  always_ff @(posedge clk) begin
    if (state == ST_IDLE && admit) begin
      tag        <= admit_tag;
      bw         <= admit_bw;
      tone_map   <= admit_map;
      log2n      <= admit_desc.log2n;
      base_word  <= admit_desc.base[TONE_CODE_AW-1:4];
      tones      <= admit_desc.tone_count;
      taper      <= admit_desc.taper_len;
      tail_start <= admit_desc.tone_count - COUNT_W'(admit_desc.taper_len);
      chains_m1  <= admit_chains_m1;
      toff       <= admit_toff;
    end
    if (state == ST_IDLE) begin
      div_rem <= '0;
    end else if (state == ST_STEP) begin
      div_rem    <= div_fits ? IDX_W'(div_shifted - (IDX_W + 1)'(taper)) : IDX_W'(div_shifted);
      taper_step <= {taper_step[STEP_W-2:0], div_fits};
    end
  end

  // Form the next phase and fold its coarse index into the first octant
  // here, which keeps the negation off the coefficient's table path
  logic [ANGLE_W-1:0] psi_next;
  logic [7:0] coarse_next;
  always_comb begin
    if (state == ST_START) begin
      psi_next = ANGLE_W'(0) - (toff_wide << 13);
    end else if (state == ST_ZOOM_START) begin
      psi_next = zoom_wide << 20;
    end else begin
      psi_next = psi + psi_step;
    end
    coarse_next = psi_next[ANGLE_W-3-:8];
  end

  // Advance the phase accumulators
  always_ff @(posedge clk) begin
    if ((state == ST_START) || (state == ST_ZOOM_START) || iss_valid) begin
      psi        <= psi_next;
      psi_octant <= coarse_next[7] ? -coarse_next : coarse_next;
    end
    if (state == ST_START) begin
      psi_step   <= toff_wide << (4'd14 - log2n);
      theta      <= ANGLE_W'(taper_step);
      taper_rise <= (COUNT_W'(taper) > COUNT_W'(1));
      taper_fall <= (tail_start == '0);
    end else if (state == ST_ZOOM_START) begin
      psi_step <= ANGLE_W'(0) - (zoom_wide << (5'd21 - 5'(log2n)));
    end

    // Move the taper angle by two steps per beat taken; it rests on the last
    // rising angle through the flat tones, which is where the falling edge
    // starts. The edge flags are set a beat ahead to keep the compares off
    // the angle's path.
    if (walk_issue && needs_beat) begin
      taper_rise <= (taken_next + 1'b1 < COUNT_W'(taper));
      taper_fall <= (taken_next >= tail_start);
      if (taper_rise) begin
        theta <= theta + ANGLE_W'({taper_step, 1'b0});
      end else if (taper_fall) begin
        theta <= theta - ANGLE_W'({taper_step, 1'b0});
      end
    end
  end

  // Describe the block for the output stage, fields change only between blocks
  logic zoom;
  assign zoom = (state == ST_ZOOM_IDLE) || (state == ST_ZOOM_START) ||
      (state == ST_ZOOM_WALK) || (state == ST_ZOOM_WAIT) || (state == ST_FIT);

  always_comb begin
    block_info            = '0;
    block_info.tag        = tag;
    block_info.bw         = bw;
    block_info.tone_map   = tone_map;
    block_info.log2n      = log2n;
    block_info.chain      = zoom ? best_chain : chain;
    block_info.zoom       = zoom;
    block_info.zoom_pass  = zoom ? zoom_pass : '0;
    block_info.last_chain = zoom || (chain == chains_m1);
  end

endmodule
