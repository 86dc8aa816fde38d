// Output rounding, record buffers and best chain

module swr_ingest_out
  import swr_pkg::*;
#(
    localparam int unsigned PROD_W   = 37,
    localparam int unsigned ENERGY_W = 36,
    localparam int unsigned RECORD_W = 2 * REC_SMP_W
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic hold,

    input logic                     iss_valid,
    input logic                     prod_valid,
    input logic signed [PROD_W-1:0] prod_re,
    input logic signed [PROD_W-1:0] prod_im,

    input logic                   block_start,
    input blk_info_t              block_info,
    input logic                   blk_sat_valid,
    input logic                   blk_sat,
    input logic      [TONE_W-1:0] input_peak,

    input  logic                rec_rd_en,
    input  logic [   IDX_W-1:0] rec_rd_addr,
    output logic [RECORD_W-1:0] rec_rd_data,

    swr_cplx_if.src out,

    output logic                  credit_ok,
    output logic                  block_idle,
    output logic                  pass_done,
    output logic                  best_valid,
    output chain_t                best_chain,
    output logic                  best_sat,
    output logic                  chain_valid,
    output chain_t                chain_index,
    output logic   [ENERGY_W-1:0] chain_energy,
    output logic   [  TONE_W-1:0] chain_peak,
    output logic                  chain_sat
);

  // A bin is issued, then spends seven cycles in the coefficient stages, the
  // multiplier, the rounding and the queue's read before it can leave; eight
  // credits keep one bin per cycle moving while the IFFT takes them
  localparam int unsigned CREDITS = 8;
  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned CREDIT_W = $clog2(CREDITS + 1);
  localparam int unsigned QUEUE_AW = $clog2(QUEUE_DEPTH);
  localparam int unsigned WIDE_W = PROD_W - 15;
  localparam int unsigned MAG_W = REC_SMP_W - 1;
  localparam int unsigned SQ_W = 2 * MAG_W;
  localparam int unsigned FIFO_W = 2 * TONE_W;
  localparam logic signed [TONE_W-1:0] SAMPLE_MAX = TONE_W'(32767);
  localparam logic signed [REC_SMP_W-1:0] RECORD_MAX = REC_SMP_W'(2047);

  logic record_mode;
  logic [IDX_W-1:0] last_index;
  assign record_mode = !block_info.zoom;
  assign last_index  = IDX_W'((1 << block_info.log2n) - 1);

  // Round the product to 16 bits, clipping symmetrically
  function automatic logic [TONE_W:0] round_sample(logic signed [PROD_W-1:0] value);
    logic signed [WIDE_W-1:0] wide;
    wide = WIDE_W'((value + PROD_W'(32768)) >>> 16);
    if (wide > WIDE_W'(SAMPLE_MAX)) begin
      return {1'b1, SAMPLE_MAX};
    end else if (wide < -WIDE_W'(SAMPLE_MAX)) begin
      return {1'b1, -SAMPLE_MAX};
    end
    return {1'b0, TONE_W'(wide)};
  endfunction

  // Round a sample to the 12-bit record, one bit wider so that 32767 + 8 cannot wrap
  function automatic logic [REC_SMP_W-1:0] record_sample(logic signed [TONE_W-1:0] value);
    logic signed [TONE_W:0] scaled;
    scaled = ((TONE_W + 1)'(value) + (TONE_W + 1)'(8)) >>> 4;
    if (scaled > (TONE_W + 1)'(RECORD_MAX)) begin
      return RECORD_MAX;
    end else if (scaled < -(TONE_W + 1)'(RECORD_MAX)) begin
      return -RECORD_MAX;
    end
    return REC_SMP_W'(scaled);
  endfunction

  // Square magnitudes, the record is clipped to 2047
  function automatic logic [MAG_W-1:0] magnitude(logic [REC_SMP_W-1:0] value);
    return MAG_W'(value[REC_SMP_W-1] ? -value : value);
  endfunction

  logic [TONE_W:0] rounded_re;
  logic [TONE_W:0] rounded_im;
  assign rounded_re = round_sample(prod_re);
  assign rounded_im = round_sample(prod_im);

  logic valid1;
  logic signed [TONE_W-1:0] y_re1;
  logic signed [TONE_W-1:0] y_im1;
  logic clip1;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      valid1 <= 1'b0;
    end else begin
      valid1 <= prod_valid;
    end
  end

  always_ff @(posedge clk) begin
    y_re1 <= rounded_re[TONE_W-1:0];
    y_im1 <= rounded_im[TONE_W-1:0];
    clip1 <= rounded_re[TONE_W] || rounded_im[TONE_W];
  end

  // Count the block's samples, they arrive in bin order
  logic [IDX_W-1:0] bin1;
  logic last1;
  assign last1 = (bin1 == last_index);

  always_ff @(posedge clk) begin
    if (!rst_n || flush || block_start) begin
      bin1 <= '0;
    end else if (valid1) begin
      bin1 <= bin1 + 1'b1;
    end
  end

  // Write the record of the current chain
  logic best_buffer;
  logic record_write;
  logic [REC_SMP_W-1:0] rec_re1;
  logic [REC_SMP_W-1:0] rec_im1;
  logic [1:0][RECORD_W-1:0] buffer_rdata;

  assign rec_re1 = record_sample(y_re1);
  assign rec_im1 = record_sample(y_im1);
  assign record_write = valid1 && record_mode;

  for (genvar buffer = 0; buffer < 2; buffer++) begin : g_record
    logic is_best;
    assign is_best = (best_buffer == 1'(buffer));

    swr_ram_sp #(
        .DEPTH(1 << MAX_LOG2N),
        .WIDTH(RECORD_W)
    ) u_record (
        .clk  (clk),
        .en   ((record_write && !is_best) || (rec_rd_en && is_best)),
        .we   (record_write && !is_best),
        .addr (record_write ? bin1 : rec_rd_addr),
        .wdata({rec_re1, rec_im1}),
        .rdata(buffer_rdata[buffer])
    );
  end

  assign rec_rd_data = buffer_rdata[best_buffer];

  // Queue samples for the IFFT in a register file, whose read data holds the
  // head. The credit count keeps the queue from overflowing.
  logic fifo_valid;
  logic [FIFO_W-1:0] fifo_data;
  logic head_last;
  logic out_fire;
  logic [IDX_W-1:0] out_index;
  logic [QUEUE_AW-1:0] write_slot;
  logic [QUEUE_AW-1:0] head_slot;
  logic [QUEUE_AW:0] stored;
  /* verilator lint_off UNUSEDSIGNAL */  // the credit count keeps the queue from filling
  logic queue_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic head_read;
  logic [QUEUE_AW-1:0] read_slot;

  // Read the next head once the old one leaves, from words written before this cycle
  assign read_slot   = head_slot + QUEUE_AW'(out_fire);
  assign head_read   = (!fifo_valid || out_fire) && (stored > (QUEUE_AW + 1)'(out_fire));
  assign queue_ready = (stored < (QUEUE_AW + 1)'(QUEUE_DEPTH));

  swr_ram_1r1w #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(FIFO_W),
      .MACRO(1'b1)
  ) u_queue (
      .clk  (clk),
      .re   (head_read),
      .raddr(read_slot),
      .rdata(fifo_data),
      .we   (prod_valid),
      .waddr(write_slot),
      .wdata({rounded_re[TONE_W-1:0], rounded_im[TONE_W-1:0]}),
      .wmask('1)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      write_slot <= '0;
      head_slot  <= '0;
      stored     <= '0;
      fifo_valid <= 1'b0;
    end else begin
      write_slot <= write_slot + QUEUE_AW'(prod_valid);
      head_slot  <= read_slot;
      stored     <= stored + (QUEUE_AW + 1)'(prod_valid) - (QUEUE_AW + 1)'(out_fire);
      fifo_valid <= head_read || (fifo_valid && !out_fire);
    end
  end

  assign head_last = (out_index == last_index);
  // The last beat also waits for its own sample to reach the peak and clip flags
  assign out.valid = fifo_valid && !hold && !(head_last && (!blk_sat_valid || valid1));
  assign out.re = fifo_data[2*TONE_W-1:TONE_W];
  assign out.im = fifo_data[TONE_W-1:0];
  assign out.last = head_last;
  assign out_fire = out.valid && out.ready;

  // Count samples in flight against the FIFO space
  logic [CREDIT_W-1:0] in_flight;
  logic [TONE_W-1:0] peak;
  logic clip_seen;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      in_flight <= '0;
      pass_done <= 1'b0;
    end else begin
      in_flight <= in_flight + CREDIT_W'(iss_valid) - CREDIT_W'(out_fire);
      pass_done <= out_fire && out.last && block_info.zoom;
    end
  end

  assign credit_ok = (in_flight < CREDIT_W'(CREDITS));

  // Track the block's output peak, clips and index
  logic [TONE_W-1:0] abs_re1;
  logic [TONE_W-1:0] abs_im1;
  assign abs_re1 = y_re1[TONE_W-1] ? -y_re1 : y_re1;
  assign abs_im1 = y_im1[TONE_W-1] ? -y_im1 : y_im1;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || block_start) begin
      out_index <= '0;
      peak      <= '0;
      clip_seen <= 1'b0;
    end else begin
      if (out_fire) begin
        out_index <= out_index + 1'b1;
      end
      if (valid1) begin
        if (abs_re1 > peak && abs_re1 >= abs_im1) begin
          peak <= abs_re1;
        end else if (abs_im1 > peak) begin
          peak <= abs_im1;
        end
        clip_seen <= clip_seen || clip1;
      end
    end
  end

  // Show saturation and peak on the last beat only, the one beat that waits
  // after every sample of the block has been counted, so held beats stay stable
  always_comb begin
    out.info      = block_info;
    out.info.sat  = head_last && ((blk_sat_valid && blk_sat) || clip_seen);
    out.info.peak = head_last ? peak : '0;
  end
  assign out.idx = out_index;

  // Sum the chain energy of the record
  logic [1:0] energy_valid;
  logic [1:0] energy_last;
  logic [MAG_W-1:0] mag_re2;
  logic [MAG_W-1:0] mag_im2;
  logic [SQ_W:0] square_sum3;
  logic [ENERGY_W-1:0] energy;
  logic energy_done;
  logic decided;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      energy_valid <= '0;
    end else begin
      energy_valid <= {energy_valid[0], record_write};
    end
  end

  always_ff @(posedge clk) begin
    energy_last <= {energy_last[0], last1};
    mag_re2     <= magnitude(rec_re1);
    mag_im2     <= magnitude(rec_im1);
    square_sum3 <= (SQ_W + 1)'(SQ_W'(mag_re2 * mag_re2)) + (SQ_W + 1)'(SQ_W'(mag_im2 * mag_im2));
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush || block_start) begin
      energy      <= '0;
      energy_done <= 1'b0;
    end else if (energy_valid[1]) begin
      energy <= energy + ENERGY_W'(square_sum3);
      if (energy_last[1]) begin
        energy_done <= 1'b1;
      end
    end
  end

  // Choose the best chain when the chain ends
  logic chain_saturated;
  logic better;
  logic [ENERGY_W-1:0] best_energy;
  logic decide;

  assign chain_saturated = blk_sat || clip_seen;
  assign decide = record_mode && energy_done && blk_sat_valid && !decided;
  assign better = !best_valid || (best_sat && !chain_saturated) ||
      ((best_sat == chain_saturated) && (energy > best_energy));

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      best_valid  <= 1'b0;
      best_buffer <= 1'b1;
      best_chain  <= '0;
      best_sat    <= 1'b0;
      decided     <= 1'b0;
      chain_valid <= 1'b0;
    end else begin
      chain_valid <= decide;
      if (block_start) begin
        decided <= 1'b0;
      end else if (decide) begin
        decided <= 1'b1;
        if (better) begin
          best_valid  <= 1'b1;
          best_buffer <= !best_buffer;
          best_chain  <= block_info.chain;
          best_sat    <= chain_saturated;
        end
      end
    end
  end

  // Keep the best energy, read only once a best chain is valid
  always_ff @(posedge clk) begin
    if (decide && better) begin
      best_energy <= energy;
    end
  end

  always_ff @(posedge clk) begin
    if (decide) begin
      chain_index  <= block_info.chain;
      chain_energy <= energy;
      chain_peak   <= input_peak;
      chain_sat    <= chain_saturated;
    end
  end

  assign block_idle = (in_flight == '0) && (block_info.zoom || decided);

endmodule
