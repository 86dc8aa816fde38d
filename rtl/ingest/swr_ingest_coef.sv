// Window and derotation coefficients

module swr_ingest_coef
  import swr_pkg::*;
#(
    localparam int unsigned ANGLE_W = 24,
    localparam int unsigned OP_W = 18
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic block_start,

    input logic               iss_valid,
    input logic               iss_zero,
    input logic               iss_record,
    input logic               iss_take,
    input logic [       31:0] iss_data,
    /* verilator lint_off UNUSEDSIGNAL */  // the lowest angle bits are below the table's resolution
    input logic [ANGLE_W-1:0] iss_phase,
    input logic [        7:0] iss_octant,
    input logic               iss_flat,
    input logic [ANGLE_W-1:0] iss_theta,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [       23:0] rec_data,

    output logic                     mul_valid,
    output logic signed [  OP_W-1:0] mul_a_re,
    output logic signed [  OP_W-1:0] mul_a_im,
    output logic signed [  OP_W-1:0] mul_b_re,
    output logic signed [  OP_W-1:0] mul_b_im,
    output logic        [TONE_W-1:0] input_peak
);

  localparam int unsigned ROM_W = 17;
  localparam int unsigned FINE_W = 11;
  localparam int unsigned PART_W = 20;
  localparam int unsigned TABLE_HIGH_W = 9;
  localparam int unsigned FINE_LOW_W = 6;
  localparam int unsigned HIGH_PART_W = TABLE_HIGH_W + FINE_W - FINE_LOW_W;
  localparam int unsigned LOW_PART_W = TABLE_HIGH_W + FINE_LOW_W;
  localparam int unsigned WEIGHT_W = 9;
  localparam int unsigned TAPER_W = 8;
  localparam int unsigned FRACTION_W = WEIGHT_W - 1;
  localparam int unsigned WPROD_W = ROM_W + WEIGHT_W - 1;
  localparam int unsigned SUM_W = WPROD_W + 1;
  localparam int unsigned ROUND_HALF = 128;
  localparam logic [WEIGHT_W-1:0] WEIGHT_UNITY = WEIGHT_W'(256);
  localparam logic [WEIGHT_W-1:0] WEIGHT_HALF = WEIGHT_W'(128);

  typedef struct packed {
    logic [HIGH_PART_W-1:0] high;
    logic [LOW_PART_W-1:0]  low;
  } part_t;

  logic [2:1] valid;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      valid <= '0;
    end else begin
      valid <= {valid[1], iss_valid};
    end
  end

  // Split the phase into quadrant, octant half and fine part
  logic swap0;
  logic [8:0] fine_high0;
  logic [FINE_W-1:0] fine0;
  assign swap0 = iss_phase[ANGLE_W-3];
  assign fine_high0 = iss_phase[13:5];
  assign fine0 = FINE_W'({fine_high0, 1'b0}) + FINE_W'(fine_high0) + FINE_W'(fine_high0 >> 3) +
      FINE_W'(fine_high0 >> 6);

  // Look up the coarse index folded into the first octant, past it the
  // tables swap roles
  logic [ROM_W-1:0] octant_sine0;
  logic [ROM_W-1:0] octant_cosine0;
  logic [ROM_W-1:0] sin_base0;
  logic [ROM_W-1:0] cos_base0;

  swr_ingest_sine_rom u_phase_rom (
      .index (iss_octant),
      .sine  (octant_sine0),
      .cosine(octant_cosine0)
  );

  assign sin_base0 = swap0 ? octant_cosine0 : octant_sine0;
  assign cos_base0 = swap0 ? octant_sine0 : octant_cosine0;

  // Look up the coarse cosine of the taper angle in weight steps
  logic [1:0] taper_quadrant0;
  logic [7:0] taper_coarse0;
  logic [7:0] taper_octant0;
  logic [TAPER_W-1:0] taper_sine0;
  logic [TAPER_W-1:0] taper_cosine0;
  logic [TAPER_W-1:0] taper_rom0;
  assign taper_quadrant0 = iss_theta[ANGLE_W-1-:2];
  assign taper_coarse0   = iss_theta[ANGLE_W-3-:8];
  assign taper_octant0   = taper_coarse0[7] ? -taper_coarse0 : taper_coarse0;

  swr_ingest_taper_rom u_taper_rom (
      .index (taper_octant0),
      .sine  (taper_sine0),
      .cosine(taper_cosine0)
  );

  assign taper_rom0 = (taper_quadrant0[0] == taper_coarse0[7]) ? taper_cosine0 : taper_sine0;

  // Form the fine products from the table values, then swap them, which
  // keeps the swap off the multipliers' inputs. Each product is split on the
  // fine part into two halves that are added a stage later, because the
  // table and a whole product do not fit one cycle.
  function automatic part_t fine_product(logic [TABLE_HIGH_W-1:0] coarse, logic [FINE_W-1:0] fine);
    return '{
        high: HIGH_PART_W'(coarse) * HIGH_PART_W'(fine[FINE_W-1:FINE_LOW_W]),
        low: LOW_PART_W'(coarse) * LOW_PART_W'(fine[FINE_LOW_W-1:0])
    };
  endfunction

  part_t sine_part0;
  part_t cosine_part0;
  part_t sin_part0;
  part_t cos_part0;
  assign sine_part0 = fine_product(octant_sine0[ROM_W-1:8], fine0);
  assign cosine_part0 = fine_product(octant_cosine0[ROM_W-1:8], fine0);
  assign sin_part0 = swap0 ? sine_part0 : cosine_part0;
  assign cos_part0 = swap0 ? cosine_part0 : sine_part0;

  // Form the window weight, half of one minus the taper cosine
  logic taper_negative0;
  logic [WEIGHT_W-1:0] weight0;
  always_comb begin
    taper_negative0 = (taper_quadrant0 == 2'd1) || (taper_quadrant0 == 2'd2);
    if (iss_flat) begin
      weight0 = WEIGHT_UNITY;
    end else if (taper_negative0) begin
      weight0 = WEIGHT_HALF + WEIGHT_W'(taper_rom0);
    end else begin
      weight0 = WEIGHT_HALF - WEIGHT_W'(taper_rom0);
    end
  end

  // Stage 1: table values, fine products and the operand
  logic zero1;
  logic record1;
  logic take1;
  logic [31:0] data1;
  logic [1:0] quadrant1;
  logic [ROM_W-1:0] sin_base1;
  logic [ROM_W-1:0] cos_base1;
  part_t sin_part1;
  part_t cos_part1;
  logic [WEIGHT_W-1:0] weight1;

  always_ff @(posedge clk) begin
    zero1     <= iss_zero;
    record1   <= iss_record;
    take1     <= iss_take;
    data1     <= iss_data;
    quadrant1 <= iss_phase[ANGLE_W-1-:2];
    sin_base1 <= sin_base0;
    cos_base1 <= cos_base0;
    sin_part1 <= sin_part0;
    cos_part1 <= cos_part0;
    weight1   <= weight0;
  end

  // Select the tone or the recorded sample
  logic signed [TONE_W-1:0] x_re1;
  logic signed [TONE_W-1:0] x_im1;
  always_comb begin
    if (zero1) begin
      x_re1 = '0;
      x_im1 = '0;
    end else if (record1) begin
      x_re1 = {rec_data[23:12], 4'b0000};
      x_im1 = {rec_data[11:0], 4'b0000};
    end else begin
      x_re1 = data1[15:0];
      x_im1 = data1[31:16];
    end
  end

  // Keep the input peak of the taken tones
  logic [TONE_W-1:0] abs_re1;
  logic [TONE_W-1:0] abs_im1;
  assign abs_re1 = x_re1[TONE_W-1] ? -x_re1 : x_re1;
  assign abs_im1 = x_im1[TONE_W-1] ? -x_im1 : x_im1;

  always_ff @(posedge clk) begin
    if (!rst_n || block_start) begin
      input_peak <= '0;
    end else if (valid[1] && take1) begin
      if (abs_re1 > input_peak && abs_re1 >= abs_im1) begin
        input_peak <= abs_re1;
      end else if (abs_im1 > input_peak) begin
        input_peak <= abs_im1;
      end
    end
  end

  // Join the fine product halves and correct the coarse values; the
  // quadrant is unfolded after the weight
  function automatic logic [PART_W-1:0] joined(part_t part);
    return (PART_W'(part.high) << FINE_LOW_W) + PART_W'(part.low);
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */  // the lowest bits are below the table's resolution
  logic [PART_W-1:0] sin_join1;
  logic [PART_W-1:0] cos_join1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ROM_W:0] sin_sum1;
  logic [ROM_W-1:0] sin_fold1;
  logic [ROM_W-1:0] cos_fold1;

  always_comb begin
    sin_join1 = joined(sin_part1);
    cos_join1 = joined(cos_part1);
    sin_sum1  = (ROM_W + 1)'(sin_base1) + (ROM_W + 1)'(sin_join1 >> 10);
    sin_fold1 = (sin_sum1 > (ROM_W + 1)'(65536)) ? ROM_W'(65536) : ROM_W'(sin_sum1);
    cos_fold1 = (ROM_W'(cos_join1 >> 10) > cos_base1) ? '0 : cos_base1 - ROM_W'(cos_join1 >> 10);
  end

  // Stage 2: first-quadrant values and weight
  logic signed [TONE_W-1:0] x_re2;
  logic signed [TONE_W-1:0] x_im2;
  logic [1:0] quadrant2;
  logic [ROM_W-1:0] sin_fold2;
  logic [ROM_W-1:0] cos_fold2;
  logic [WEIGHT_W-1:0] weight2;

  always_ff @(posedge clk) begin
    x_re2     <= x_re1;
    x_im2     <= x_im1;
    quadrant2 <= quadrant1;
    sin_fold2 <= sin_fold1;
    cos_fold2 <= cos_fold1;
    weight2   <= weight1;
  end

  // Weight the unsigned values; a weight of 256 is a shift, so the products
  // only need the weight's low eight bits. The multiplier's operand register
  // takes the rounded coefficient, so the weighting has no stage of its own.
  logic [WPROD_W-1:0] sin_weighted2;
  logic [WPROD_W-1:0] cos_weighted2;

  always_comb begin
    if (weight2[FRACTION_W]) begin
      sin_weighted2 = WPROD_W'(sin_fold2) << FRACTION_W;
      cos_weighted2 = WPROD_W'(cos_fold2) << FRACTION_W;
    end else begin
      sin_weighted2 = WPROD_W'(weight2[FRACTION_W-1:0]) * WPROD_W'(sin_fold2);
      cos_weighted2 = WPROD_W'(weight2[FRACTION_W-1:0]) * WPROD_W'(cos_fold2);
    end
  end

  // Unfold the quadrant and round the coefficient, a negative one as the
  // complement plus one; the multiplier registers the result
  function automatic logic signed [OP_W-1:0] round_coefficient(logic negative,
                                                                logic [WPROD_W-1:0] magnitude);
    logic signed [SUM_W-1:0] term;
    /* verilator lint_off UNUSEDSIGNAL */  // a coefficient fits 18 bits
    logic signed [SUM_W-1:0] rounded;
    /* verilator lint_on UNUSEDSIGNAL */
    term = negative ? ~SUM_W'(magnitude) : SUM_W'(magnitude);
    rounded = (term + (negative ? SUM_W'(ROUND_HALF + 1) : SUM_W'(ROUND_HALF))) >>> FRACTION_W;
    return OP_W'(rounded);
  endfunction

  logic cos_negative2;
  logic sin_negative2;
  logic [WPROD_W-1:0] cos_magnitude2;
  logic [WPROD_W-1:0] sin_magnitude2;
  assign cos_negative2 = (quadrant2 == 2'd1) || (quadrant2 == 2'd2);
  assign sin_negative2 = quadrant2[1];
  assign cos_magnitude2 = quadrant2[0] ? sin_weighted2 : cos_weighted2;
  assign sin_magnitude2 = quadrant2[0] ? cos_weighted2 : sin_weighted2;

  assign mul_valid = valid[2];
  assign mul_a_re = OP_W'(x_re2);
  assign mul_a_im = OP_W'(x_im2);
  assign mul_b_re = round_coefficient(cos_negative2, cos_magnitude2);
  assign mul_b_im = round_coefficient(sin_negative2, sin_magnitude2);

endmodule
