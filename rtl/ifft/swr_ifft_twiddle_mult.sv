// IFFT rotator partial products

module swr_ifft_twiddle_mult #(
    parameter  int unsigned COEF_W     = 18,
    parameter  int unsigned HIGH_W     = 8,
    parameter  int unsigned LOW_W      = 10,
    parameter  int unsigned DATA_PARTS = 1,
    localparam int unsigned LOW_WEIGHT = 10,
    localparam int unsigned DATA_W     = HIGH_W + LOW_WEIGHT,
    localparam int unsigned COEF_LOW_W = 9,
    localparam int unsigned COEF_PARTS = 2,
    localparam int unsigned PARTS      = COEF_PARTS * DATA_PARTS,
    localparam int unsigned PRODUCT_W  = COEF_W + DATA_W
) (
    input  logic                                    clk,
    input  logic                                    adv,
    input  logic signed [COEF_W-1:0]                coef,
    input  logic signed [HIGH_W-1:0]                data_high,
    input  logic        [ LOW_W-1:0]                data_low,
    output logic        [ PARTS-1:0][PRODUCT_W-1:0] terms
);

  typedef logic signed [PRODUCT_W-1:0] product_t;

  // The data operand is data_high x 2^10 + data_low. A low piece of 11 bits
  // holds the carry of a split pre-add, which overlaps the high piece.
  if (LOW_W != LOW_WEIGHT && LOW_W != LOW_WEIGHT + 1) begin : g_low_check
    $error("swr_ifft_twiddle_mult takes a low data piece of 10 or 11 bits");
  end

  // Take an overlapping low piece as a product of its own
  if (LOW_W != LOW_WEIGHT && DATA_PARTS != 2) begin : g_parts_check
    $error("swr_ifft_twiddle_mult takes a low data piece of 11 bits in two parts");
  end

  // Register one partial product per pair of parts. A low part is taken as
  // unsigned and the top part carries the sign.
  for (genvar c = 0; c < COEF_PARTS; c++) begin : g_coef
    localparam int unsigned C_LSB = c * COEF_LOW_W;
    localparam int unsigned C_W = (c + 1 < COEF_PARTS) ? COEF_LOW_W : COEF_W - C_LSB;
    localparam bit C_SIGNED = (c + 1 == COEF_PARTS);

    logic signed [C_W:0] coef_part;

    if (C_SIGNED) begin : g_signed
      assign coef_part = (C_W + 1)'(coef >>> C_LSB);
    end else begin : g_unsigned
      assign coef_part = {1'b0, coef[C_LSB+:C_W]};
    end

    if (DATA_PARTS == 2) begin : g_split
      localparam int unsigned LOW_PART_W = C_W + LOW_W + (C_SIGNED ? 0 : 1);
      localparam int unsigned HIGH_PART_W = C_W + HIGH_W;

      logic signed [ LOW_PART_W-1:0] low_part;
      logic signed [HIGH_PART_W-1:0] high_part;

      always_ff @(posedge clk) begin
        if (adv) begin
          low_part  <= LOW_PART_W'(LOW_PART_W'(coef_part) * LOW_PART_W'({1'b0, data_low}));
          high_part <= HIGH_PART_W'(HIGH_PART_W'(coef_part) * HIGH_PART_W'(data_high));
        end
      end

      // Place the parts at their weights in the product
      assign terms[2*c]   = product_t'(low_part) <<< C_LSB;
      assign terms[2*c+1] = product_t'(high_part) <<< (C_LSB + LOW_WEIGHT);
    end else begin : g_whole
      localparam int unsigned PART_W = C_W + DATA_W;

      logic signed [PART_W-1:0] part;

      always_ff @(posedge clk) begin
        if (adv) begin
          part <= PART_W'(PART_W'(coef_part) * PART_W'($signed({data_high, data_low})));
        end
      end

      // Place the part at its weight in the product
      assign terms[c] = product_t'(part) <<< C_LSB;
    end
  end

endmodule
