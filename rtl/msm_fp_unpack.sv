module msm_fp_unpack
  import msm_pkg::*;
(
    input  fmt_e        i_fmt,
    input  logic [31:0] i_bits,
    input  logic [ 7:0] i_quant,
    input  logic [15:0] i_scale,
    output logic [31:0] o_value
);

  localparam int HALF_FRAC_W = 10;
  localparam int HALF_LZC_W = $clog2(HALF_FRAC_W + 1);
  localparam int HALF_TO_SINGLE_BIAS = 112;
  localparam int QUANT_W = 8;
  localparam int SCALED_W = QUANT_W + HALF_FRAC_W + 1;
  localparam int SCALED_LZC_W = $clog2(SCALED_W + 1);
  localparam int SCALED_TO_SINGLE_BIAS = 120;

  // half precision
  logic                   half_sign;
  logic [            4:0] half_exp;
  logic [HALF_FRAC_W-1:0] half_frac;
  logic [ HALF_LZC_W-1:0] half_lzc;
  logic [HALF_FRAC_W-1:0] half_norm;
  logic [           31:0] half_value;

  assign half_sign = i_bits[15];
  assign half_exp  = i_bits[14:10];
  assign half_frac = i_bits[9:0];

  msm_lead_zeros #(
      .WIDTH(HALF_FRAC_W)
  ) u_half_zeros (
      .i_value(half_frac),
      .o_count(half_lzc)
  );

  assign half_norm = half_frac << (half_lzc + 1'b1);

  // subnormal halves are normal singles, so they are normalized here
  always_comb begin
    if (half_exp == 5'h1F) begin
      half_value = {half_sign, 8'hFF, half_frac, 13'd0};
    end else if (half_exp != '0) begin
      half_value = {half_sign, 8'(half_exp) + 8'(HALF_TO_SINGLE_BIAS), half_frac, 13'd0};
    end else if (half_frac != '0) begin
      half_value = {half_sign, 8'(HALF_TO_SINGLE_BIAS) - 8'(half_lzc), half_norm, 13'd0};
    end else begin
      half_value = {half_sign, 31'd0};
    end
  end

  // int8 times the FP16 scale, exact in single precision
  logic                    quant_sign;
  logic [     QUANT_W-1:0] quant_mag;
  logic                    scale_sign;
  logic [             4:0] scale_exp;
  logic [ HALF_FRAC_W-1:0] scale_frac;
  logic [   HALF_FRAC_W:0] scale_sig;
  logic [    SCALED_W-1:0] scaled;
  logic [SCALED_LZC_W-1:0] scaled_lzc;
  logic [    SCALED_W-1:0] scaled_norm;
  logic [             7:0] scaled_exp;
  logic                    product_sign;
  logic [            31:0] quant_value;

  assign quant_sign = i_quant[QUANT_W-1];
  assign quant_mag = quant_sign ? -i_quant : i_quant;
  assign scale_sign = i_scale[15];
  assign scale_exp = i_scale[14:10];
  assign scale_frac = i_scale[9:0];
  assign scale_sig = {scale_exp != '0, scale_frac};
  assign scaled = SCALED_W'(quant_mag) * SCALED_W'(scale_sig);

  msm_lead_zeros #(
      .WIDTH(SCALED_W)
  ) u_scaled_zeros (
      .i_value(scaled),
      .o_count(scaled_lzc)
  );

  assign scaled_norm = scaled << (scaled_lzc + 1'b1);
  assign scaled_exp   = 8'(scale_exp == '0 ? 5'd1 : scale_exp) + 8'(SCALED_TO_SINGLE_BIAS)
      - 8'(scaled_lzc);
  assign product_sign = quant_sign ^ scale_sign;

  always_comb begin
    if (scale_exp == 5'h1F && (scale_frac != '0 || quant_mag == '0)) begin
      quant_value = FP32_QNAN;
    end else if (scale_exp == 5'h1F) begin
      quant_value = {product_sign, 8'hFF, 23'd0};
    end else if (scaled == '0) begin
      quant_value = {product_sign, 31'd0};
    end else begin
      quant_value = {product_sign, scaled_exp, scaled_norm, 4'd0};
    end
  end

  always_comb begin
    unique case (i_fmt)
      FMT_FP32: o_value = i_bits;
      FMT_BF16: o_value = {i_bits[15:0], 16'd0};
      FMT_FP16: o_value = half_value;
      default:  o_value = quant_value;
    endcase
  end

endmodule
