// Window and derotation coefficients

module swr_ingest_coef
  import swr_pkg::*;
#(
    localparam int unsigned ANGLE_W = 24,
    localparam int unsigned OP_W = 18,
    localparam int unsigned BIN_TAG_W = IDX_W + 1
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
    input logic [  IDX_W-1:0] iss_bin,
    input logic               iss_last,
    input logic [       23:0] rec_data,

    output logic                        mul_valid,
    output logic signed [     OP_W-1:0] mul_a_re,
    output logic signed [     OP_W-1:0] mul_a_im,
    output logic signed [     OP_W-1:0] mul_b_re,
    output logic signed [     OP_W-1:0] mul_b_im,
    output logic        [BIN_TAG_W-1:0] mul_tag,
    output logic        [   TONE_W-1:0] input_peak
);

  localparam int unsigned ROM_W = 17;
  localparam int unsigned FINE_W = 11;
  localparam int unsigned PART_W = 20;
  localparam int unsigned WPROD_W = 2 * OP_W;
  localparam logic signed [OP_W-1:0] UNITY = OP_W'(65536);

  logic [6:1] valid;

  // Stage 1: operand and table lookups
  logic zero1;
  logic record1;
  logic take1;
  logic [31:0] data1;
  logic [ANGLE_W-1:5] phase1;
  logic flat1;
  logic [ANGLE_W-1:14] theta1;
  logic [BIN_TAG_W-1:0] tag1;

  always_ff @(posedge clk) begin
    zero1   <= iss_zero;
    record1 <= iss_record;
    take1   <= iss_take;
    data1   <= iss_data;
    phase1  <= iss_phase[ANGLE_W-1:5];
    flat1   <= iss_flat;
    theta1  <= iss_theta[ANGLE_W-1:14];
    tag1    <= {iss_last, iss_bin};
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      valid <= '0;
    end else begin
      valid <= {valid[5:1], iss_valid};
    end
  end

  // Select the tone or the recorded sample
  logic signed [OP_W-1:0] x_re1;
  logic signed [OP_W-1:0] x_im1;
  always_comb begin
    if (zero1) begin
      x_re1 = '0;
      x_im1 = '0;
    end else if (record1) begin
      x_re1 = OP_W'(signed'(rec_data[23:12])) <<< 4;
      x_im1 = OP_W'(signed'(rec_data[11:0])) <<< 4;
    end else begin
      x_re1 = OP_W'(signed'(data1[15:0]));
      x_im1 = OP_W'(signed'(data1[31:16]));
    end
  end

  // Keep the input peak of the taken tones
  logic [TONE_W-1:0] abs_re1;
  logic [TONE_W-1:0] abs_im1;
  assign abs_re1 = x_re1[OP_W-1] ? TONE_W'(-x_re1) : TONE_W'(x_re1);
  assign abs_im1 = x_im1[OP_W-1] ? TONE_W'(-x_im1) : TONE_W'(x_im1);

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

  // Split the angle into quadrant, coarse index and fine part
  logic [1:0] quadrant1;
  logic [7:0] coarse1;
  logic [8:0] fine_high1;
  logic [FINE_W-1:0] fine1;
  logic [ROM_W-1:0] sin_base1;
  logic [ROM_W-1:0] cos_base1;
  assign quadrant1 = phase1[ANGLE_W-1-:2];
  assign coarse1 = phase1[ANGLE_W-3-:8];
  assign fine_high1 = phase1[13:5];
  assign fine1 = FINE_W'({fine_high1, 1'b0}) + FINE_W'(fine_high1) + FINE_W'(fine_high1 >> 3) +
      FINE_W'(fine_high1 >> 6);

  swr_ingest_sine_rom u_sin_rom (
      .index(9'(coarse1)),
      .value(sin_base1)
  );

  swr_ingest_sine_rom u_cos_rom (
      .index(9'd256 - 9'(coarse1)),
      .value(cos_base1)
  );

  // Look up the coarse cosine of the taper angle
  logic [1:0] taper_quadrant1;
  logic [7:0] taper_coarse1;
  logic [ROM_W-1:0] taper_rom1;
  logic signed [OP_W-1:0] taper_cos1;
  assign taper_quadrant1 = theta1[ANGLE_W-1-:2];
  assign taper_coarse1   = theta1[ANGLE_W-3-:8];

  swr_ingest_sine_rom u_taper_rom (
      .index(taper_quadrant1[0] ? 9'(taper_coarse1) : 9'd256 - 9'(taper_coarse1)),
      .value(taper_rom1)
  );

  assign taper_cos1 = (taper_quadrant1 == 2'd1 || taper_quadrant1 == 2'd2) ?
      -OP_W'(taper_rom1) : OP_W'(taper_rom1);

  // Stage 2: fine products
  logic signed [OP_W-1:0] x_re2;
  logic signed [OP_W-1:0] x_im2;
  logic [1:0] quadrant2;
  logic [ROM_W-1:0] sin_base2;
  logic [ROM_W-1:0] cos_base2;
  logic [FINE_W-1:0] fine2;
  logic signed [OP_W-1:0] taper_cos2;
  logic flat2;
  logic [BIN_TAG_W-1:0] tag2;

  always_ff @(posedge clk) begin
    x_re2      <= x_re1;
    x_im2      <= x_im1;
    quadrant2  <= quadrant1;
    sin_base2  <= sin_base1;
    cos_base2  <= cos_base1;
    fine2      <= fine1;
    taper_cos2 <= taper_cos1;
    flat2      <= flat1;
    tag2       <= tag1;
  end

  logic signed [OP_W-1:0] x_re3;
  logic signed [OP_W-1:0] x_im3;
  logic [1:0] quadrant3;
  logic [ROM_W-1:0] sin_base3;
  logic [ROM_W-1:0] cos_base3;
  logic [PART_W-1:0] sin_part3;
  logic [PART_W-1:0] cos_part3;
  logic signed [OP_W-1:0] taper_cos3;
  logic flat3;
  logic [BIN_TAG_W-1:0] tag3;

  always_ff @(posedge clk) begin
    x_re3      <= x_re2;
    x_im3      <= x_im2;
    quadrant3  <= quadrant2;
    sin_base3  <= sin_base2;
    cos_base3  <= cos_base2;
    sin_part3  <= PART_W'(cos_base2[ROM_W-1:8]) * PART_W'(fine2);
    cos_part3  <= PART_W'(sin_base2[ROM_W-1:8]) * PART_W'(fine2);
    taper_cos3 <= taper_cos2;
    flat3      <= flat2;
    tag3       <= tag2;
  end

  // Stage 3: correct the coarse values and unfold the quadrant
  logic [ROM_W:0] sin_sum3;
  logic [ROM_W-1:0] sin_fold3;
  logic [ROM_W-1:0] cos_fold3;
  logic signed [OP_W-1:0] sin_a3;
  logic signed [OP_W-1:0] cos_a3;
  logic signed [OP_W-1:0] cos_psi3;
  logic signed [OP_W-1:0] sin_psi3;
  logic signed [OP_W:0] weight_sum3;
  logic signed [OP_W-1:0] weight3;

  always_comb begin
    sin_sum3  = (ROM_W + 1)'(sin_base3) + (ROM_W + 1)'(sin_part3 >> 10);
    sin_fold3 = (sin_sum3 > (ROM_W + 1)'(65536)) ? ROM_W'(65536) : ROM_W'(sin_sum3);
    cos_fold3 = (ROM_W'(cos_part3 >> 10) > cos_base3) ? '0 : cos_base3 - ROM_W'(cos_part3 >> 10);
    sin_a3    = OP_W'(sin_fold3);
    cos_a3    = OP_W'(cos_fold3);
    unique case (quadrant3)
      2'd0: begin
        cos_psi3 = cos_a3;
        sin_psi3 = sin_a3;
      end
      2'd1: begin
        cos_psi3 = -sin_a3;
        sin_psi3 = cos_a3;
      end
      2'd2: begin
        cos_psi3 = -cos_a3;
        sin_psi3 = -sin_a3;
      end
      default: begin
        cos_psi3 = sin_a3;
        sin_psi3 = -cos_a3;
      end
    endcase
    weight_sum3 = (OP_W + 1)'(UNITY) - (OP_W + 1)'(taper_cos3);
    weight3 = flat3 ? UNITY : OP_W'(weight_sum3 >>> 1);
  end

  logic signed [OP_W-1:0] x_re4;
  logic signed [OP_W-1:0] x_im4;
  logic signed [OP_W-1:0] cos_psi4;
  logic signed [OP_W-1:0] sin_psi4;
  logic signed [OP_W-1:0] weight4;
  logic [BIN_TAG_W-1:0] tag4;

  always_ff @(posedge clk) begin
    x_re4    <= x_re3;
    x_im4    <= x_im3;
    cos_psi4 <= cos_psi3;
    sin_psi4 <= sin_psi3;
    weight4  <= weight3;
    tag4     <= tag3;
  end

  // Stage 4: weight times rotation, split on the rotation into two 18 x 9
  // products because a full 18 x 18 product does not fit one cycle
  localparam int unsigned LOW_W = OP_W / 2;
  localparam int unsigned HIGH_W = OP_W - LOW_W;
  localparam int unsigned LOW_PART_W = OP_W + LOW_W + 1;
  localparam int unsigned HIGH_PART_W = OP_W + HIGH_W;

  logic signed [OP_W-1:0] x_re5;
  logic signed [OP_W-1:0] x_im5;
  logic signed [HIGH_PART_W-1:0] weighted_re_high5;
  logic signed [LOW_PART_W-1:0] weighted_re_low5;
  logic signed [HIGH_PART_W-1:0] weighted_im_high5;
  logic signed [LOW_PART_W-1:0] weighted_im_low5;
  logic [BIN_TAG_W-1:0] tag5;

  always_ff @(posedge clk) begin
    x_re5             <= x_re4;
    x_im5             <= x_im4;
    weighted_re_high5 <= HIGH_PART_W'(weight4) * HIGH_PART_W'($signed(cos_psi4[OP_W-1:LOW_W]));
    weighted_re_low5  <= LOW_PART_W'(weight4) * LOW_PART_W'({1'b0, cos_psi4[LOW_W-1:0]});
    weighted_im_high5 <= HIGH_PART_W'(weight4) * HIGH_PART_W'($signed(sin_psi4[OP_W-1:LOW_W]));
    weighted_im_low5  <= LOW_PART_W'(weight4) * LOW_PART_W'({1'b0, sin_psi4[LOW_W-1:0]});
    tag5              <= tag4;
  end

  // Stage 5: join the halves and round the coefficient, whose products stay
  // below 2^33 in magnitude
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [WPROD_W-1:0] round_re5;
  logic signed [WPROD_W-1:0] round_im5;
  /* verilator lint_on UNUSEDSIGNAL */
  assign round_re5 = ((WPROD_W'(weighted_re_high5) <<< LOW_W) + WPROD_W'(weighted_re_low5) +
                      WPROD_W'(32768)) >>> 16;
  assign round_im5 = ((WPROD_W'(weighted_im_high5) <<< LOW_W) + WPROD_W'(weighted_im_low5) +
                      WPROD_W'(32768)) >>> 16;

  always_ff @(posedge clk) begin
    mul_a_re <= x_re5;
    mul_a_im <= x_im5;
    mul_b_re <= OP_W'(round_re5);
    mul_b_im <= OP_W'(round_im5);
    mul_tag  <= tag5;
  end

  assign mul_valid = valid[6];

endmodule
