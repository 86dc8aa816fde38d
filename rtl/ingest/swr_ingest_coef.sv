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
  localparam int unsigned WEIGHT_W = 9;
  localparam int unsigned WEIGHT_SHIFT = 9;
  localparam int unsigned WPROD_W = OP_W + WEIGHT_W + 1;
  localparam logic [WEIGHT_W-1:0] WEIGHT_UNITY = WEIGHT_W'(256);
  localparam int unsigned WEIGHT_BIAS = 65536 + 256;

  logic [3:1] valid;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      valid <= '0;
    end else begin
      valid <= {valid[2:1], iss_valid};
    end
  end

  // Split the phase into quadrant, coarse index and fine part
  logic [7:0] coarse0;
  logic [8:0] fine_high0;
  logic [FINE_W-1:0] fine0;
  assign coarse0 = iss_phase[ANGLE_W-3-:8];
  assign fine_high0 = iss_phase[13:5];
  assign fine0 = FINE_W'({fine_high0, 1'b0}) + FINE_W'(fine_high0) + FINE_W'(fine_high0 >> 3) +
      FINE_W'(fine_high0 >> 6);

  // Fold the coarse index into the first octant, past it the tables swap roles
  logic [7:0] octant0;
  logic [ROM_W-1:0] octant_sine0;
  logic [ROM_W-1:0] octant_cosine0;
  logic [ROM_W-1:0] sin_base0;
  logic [ROM_W-1:0] cos_base0;
  assign octant0 = coarse0[7] ? -coarse0 : coarse0;

  swr_ingest_sine_rom u_phase_rom (
      .index (octant0),
      .sine  (octant_sine0),
      .cosine(octant_cosine0)
  );

  assign sin_base0 = coarse0[7] ? octant_cosine0 : octant_sine0;
  assign cos_base0 = coarse0[7] ? octant_sine0 : octant_cosine0;

  // Look up the coarse cosine of the taper angle
  logic [1:0] taper_quadrant0;
  logic [7:0] taper_coarse0;
  logic [7:0] taper_octant0;
  logic [ROM_W-1:0] taper_sine0;
  logic [ROM_W-1:0] taper_cosine0;
  logic [ROM_W-1:0] taper_rom0;
  assign taper_quadrant0 = iss_theta[ANGLE_W-1-:2];
  assign taper_coarse0   = iss_theta[ANGLE_W-3-:8];
  assign taper_octant0   = taper_coarse0[7] ? -taper_coarse0 : taper_coarse0;

  swr_ingest_sine_rom u_taper_rom (
      .index (taper_octant0),
      .sine  (taper_sine0),
      .cosine(taper_cosine0)
  );

  assign taper_rom0 = (taper_quadrant0[0] == taper_coarse0[7]) ? taper_cosine0 : taper_sine0;

  // Form the fine products from the coarse values
  logic [PART_W-1:0] sin_part0;
  logic [PART_W-1:0] cos_part0;
  assign sin_part0 = PART_W'(cos_base0[ROM_W-1:8]) * PART_W'(fine0);
  assign cos_part0 = PART_W'(sin_base0[ROM_W-1:8]) * PART_W'(fine0);

  // Form the window weight from the taper cosine, 0 to 256, rounded
  logic taper_negative0;
  logic [OP_W:0] weight_sum0;
  logic [WEIGHT_W-1:0] weight0;
  always_comb begin
    taper_negative0 = (taper_quadrant0 == 2'd1) || (taper_quadrant0 == 2'd2);
    weight_sum0 = taper_negative0 ? (OP_W + 1)'(WEIGHT_BIAS) + (OP_W + 1)'(taper_rom0) :
        (OP_W + 1)'(WEIGHT_BIAS) - (OP_W + 1)'(taper_rom0);
    weight0 = iss_flat ? WEIGHT_UNITY : WEIGHT_W'(weight_sum0 >> WEIGHT_SHIFT);
  end

  // Stage 1: table values, fine products and the operand
  logic zero1;
  logic record1;
  logic take1;
  logic [31:0] data1;
  logic [1:0] quadrant1;
  logic [ROM_W-1:0] sin_base1;
  logic [ROM_W-1:0] cos_base1;
  logic [PART_W-1:0] sin_part1;
  logic [PART_W-1:0] cos_part1;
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

  // Correct the coarse values and unfold the quadrant
  logic [ROM_W:0] sin_sum1;
  logic [ROM_W-1:0] sin_fold1;
  logic [ROM_W-1:0] cos_fold1;
  logic signed [OP_W-1:0] sin_a1;
  logic signed [OP_W-1:0] cos_a1;
  logic signed [OP_W-1:0] cos_psi1;
  logic signed [OP_W-1:0] sin_psi1;

  always_comb begin
    sin_sum1  = (ROM_W + 1)'(sin_base1) + (ROM_W + 1)'(sin_part1 >> 10);
    sin_fold1 = (sin_sum1 > (ROM_W + 1)'(65536)) ? ROM_W'(65536) : ROM_W'(sin_sum1);
    cos_fold1 = (ROM_W'(cos_part1 >> 10) > cos_base1) ? '0 : cos_base1 - ROM_W'(cos_part1 >> 10);
    sin_a1    = OP_W'(sin_fold1);
    cos_a1    = OP_W'(cos_fold1);
    unique case (quadrant1)
      2'd0: begin
        cos_psi1 = cos_a1;
        sin_psi1 = sin_a1;
      end
      2'd1: begin
        cos_psi1 = -sin_a1;
        sin_psi1 = cos_a1;
      end
      2'd2: begin
        cos_psi1 = -cos_a1;
        sin_psi1 = -sin_a1;
      end
      default: begin
        cos_psi1 = sin_a1;
        sin_psi1 = -cos_a1;
      end
    endcase
  end

  // Stage 2: rotation and weight
  logic signed [TONE_W-1:0] x_re2;
  logic signed [TONE_W-1:0] x_im2;
  logic signed [OP_W-1:0] cos_psi2;
  logic signed [OP_W-1:0] sin_psi2;
  logic [WEIGHT_W-1:0] weight2;

  always_ff @(posedge clk) begin
    x_re2    <= x_re1;
    x_im2    <= x_im1;
    cos_psi2 <= cos_psi1;
    sin_psi2 <= sin_psi1;
    weight2  <= weight1;
  end

  // Stage 3: weight times rotation
  logic signed [TONE_W-1:0] x_re3;
  logic signed [TONE_W-1:0] x_im3;
  logic signed [WEIGHT_W:0] weight_factor2;
  logic signed [WPROD_W-1:0] weighted_re3;
  logic signed [WPROD_W-1:0] weighted_im3;

  assign weight_factor2 = {1'b0, weight2};

  always_ff @(posedge clk) begin
    x_re3        <= x_re2;
    x_im3        <= x_im2;
    weighted_re3 <= WPROD_W'(weight_factor2) * WPROD_W'(cos_psi2);
    weighted_im3 <= WPROD_W'(weight_factor2) * WPROD_W'(sin_psi2);
  end

  // Round the coefficient; the multiplier registers the result
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [WPROD_W-1:0] round_re3;
  logic signed [WPROD_W-1:0] round_im3;
  /* verilator lint_on UNUSEDSIGNAL */
  assign round_re3 = (weighted_re3 + WPROD_W'(128)) >>> 8;
  assign round_im3 = (weighted_im3 + WPROD_W'(128)) >>> 8;

  assign mul_valid = valid[3];
  assign mul_a_re = OP_W'(x_re3);
  assign mul_a_im = OP_W'(x_im3);
  assign mul_b_re = OP_W'(round_re3);
  assign mul_b_im = OP_W'(round_im3);

endmodule
