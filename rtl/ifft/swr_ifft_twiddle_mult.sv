// IFFT rotator partial products

module swr_ifft_twiddle_mult #(
    parameter  int unsigned COEF_W     = 18,
    parameter  int unsigned DATA_W     = 20,
    localparam int unsigned COEF_LOW_W = 9,
    localparam int unsigned LOW_W      = COEF_LOW_W + DATA_W,
    localparam int unsigned HIGH_W     = COEF_W - COEF_LOW_W + DATA_W,
    localparam int unsigned DATA_LOW_W = 10,
    // A data operand of 19 bits or more is split as well, so that no partial
    // product is much over 20 bits
    localparam int unsigned DATA_PARTS = (DATA_W >= 19) ? 2 : 1,
    localparam int unsigned COEF_PARTS = 2
) (
    input  logic                     clk,
    input  logic                     adv,
    input  logic signed [COEF_W-1:0] coef,
    input  logic signed [DATA_W-1:0] data,
    input  logic                     negate,
    output logic signed [ LOW_W-1:0] low,
    output logic signed [HIGH_W-1:0] high
);

  typedef logic signed [HIGH_W-1:0] high_t;
  typedef logic signed [LOW_W-1:0] low_t;

  low_t  low_term [DATA_PARTS];
  high_t high_term[DATA_PARTS];
  logic  negated;

  // Register one partial product per pair of parts, inverted when the product
  // is negated. A low part is taken as unsigned and the top part carries the
  // sign.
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

    for (genvar d = 0; d < DATA_PARTS; d++) begin : g_data
      localparam int unsigned D_LSB = d * DATA_LOW_W;
      localparam int unsigned D_W = (d + 1 < DATA_PARTS) ? DATA_LOW_W : DATA_W - D_LSB;
      localparam bit D_SIGNED = (d + 1 == DATA_PARTS);
      localparam int unsigned PART_W = C_W + D_W + ((C_SIGNED || D_SIGNED) ? 0 : 1);

      logic signed [D_W:0] data_part;
      logic signed [PART_W-1:0] part;

      if (D_SIGNED) begin : g_signed
        assign data_part = (D_W + 1)'(data >>> D_LSB);
      end else begin : g_unsigned
        assign data_part = {1'b0, data[D_LSB+:D_W]};
      end

      always_ff @(posedge clk) begin
        if (adv) begin
          part <= PART_W'(PART_W'(coef_part) * PART_W'(data_part)) ^ {PART_W{negate}};
        end
      end

      if (C_SIGNED) begin : g_high
        assign high_term[d] = high_t'(part) <<< D_LSB;
      end else begin : g_low
        assign low_term[d] = low_t'(part) <<< D_LSB;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (adv) begin
      negated <= negate;
    end
  end

  // Join the data parts of each coefficient part, with the one that each
  // inverted part lacks
  always_comb begin
    low  = '0;
    high = '0;
    for (int d = 0; d < DATA_PARTS; d++) begin
      low  = low + low_term[d] + (low_t'(negated) <<< (d * DATA_LOW_W));
      high = high + high_term[d] + (high_t'(negated) <<< (d * DATA_LOW_W));
    end
  end

endmodule
