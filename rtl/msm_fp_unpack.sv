module msm_fp_unpack
  import msm_pkg::*;
(
    input  fmt_e                    i_fmt,
    input  logic [            31:0] i_bits,
    input  logic [             7:0] i_byte,
    input  logic [            15:0] i_scale,
    input  logic [EXP_OFFSET_W-1:0] i_exp_offset,
    output logic [            31:0] o_value
);

  localparam int HALF_FRAC_W = 10;
  localparam int HALF_LZC_W = $clog2(HALF_FRAC_W + 1);
  localparam int HALF_TO_SINGLE_BIAS = 112;
  localparam int QUANT_W = 8;
  localparam int SCALED_W = QUANT_W + HALF_FRAC_W + 1;
  localparam int SCALED_LZC_W = $clog2(SCALED_W + 1);
  localparam int SCALED_TO_SINGLE_BIAS = 120;
  localparam int FP8_FRAC_W = 3;
  localparam int FP8_LZC_W = $clog2(FP8_FRAC_W + 1);
  localparam int E4M3_TO_SINGLE_BIAS = 120;
  localparam int E5M2_TO_SINGLE_BIAS = 112;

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

  assign quant_sign = i_byte[QUANT_W-1];
  assign quant_mag = quant_sign ? -i_byte : i_byte;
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

  // E4M3 and E5M2 times 2^k: k only moves the exponent, and every encoding
  // at every k is a normal single or a zero, so nothing is rounded
  logic                  fp8_e5m2;
  logic                  fp8_sign;
  logic [           4:0] fp8_exp;
  logic [FP8_FRAC_W-1:0] fp8_frac;
  logic [ FP8_LZC_W-1:0] fp8_lzc;
  logic [FP8_FRAC_W-1:0] fp8_norm;
  logic [           7:0] fp8_offset;
  logic [           7:0] fp8_base;
  logic                  fp8_nan;
  logic                  fp8_infinite;
  logic [          31:0] fp8_value;

  assign fp8_e5m2 = i_fmt == FMT_E5M2;
  assign fp8_sign = i_byte[7];
  assign fp8_exp = fp8_e5m2 ? i_byte[6:2] : {1'b0, i_byte[6:3]};
  assign fp8_frac = fp8_e5m2 ? {i_byte[1:0], 1'b0} : i_byte[2:0];
  assign fp8_offset = 8'($signed(i_exp_offset));
  assign fp8_base = 8'(fp8_e5m2 ? E5M2_TO_SINGLE_BIAS : E4M3_TO_SINGLE_BIAS) + fp8_offset;

  msm_lead_zeros #(
      .WIDTH(FP8_FRAC_W)
  ) u_fp8_zeros (
      .i_value(fp8_frac),
      .o_count(fp8_lzc)
  );

  assign fp8_norm = fp8_frac << (fp8_lzc + 1'b1);

  // E4M3 has no infinity and one NaN per sign, S.1111.111
  assign fp8_nan = fp8_e5m2 ? fp8_exp == 5'h1F && fp8_frac != '0 : i_byte[6:0] == 7'h7F;
  assign fp8_infinite = fp8_e5m2 && fp8_exp == 5'h1F && fp8_frac == '0;

  always_comb begin
    if (fp8_nan) begin
      fp8_value = FP32_QNAN;
    end else if (fp8_infinite) begin
      fp8_value = {fp8_sign, 8'hFF, 23'd0};
    end else if (fp8_exp != '0) begin
      fp8_value = {fp8_sign, fp8_base + 8'(fp8_exp), fp8_frac, 20'd0};
    end else if (fp8_frac != '0) begin
      fp8_value = {fp8_sign, fp8_base - 8'(fp8_lzc), fp8_norm, 20'd0};
    end else begin
      fp8_value = {fp8_sign, 31'd0};
    end
  end

  // the INT8 product arrives last, so it takes the final select alone
  logic [31:0] early_value;

  always_comb begin
    unique case (i_fmt)
      FMT_FP32: early_value = i_bits;
      FMT_BF16: early_value = {i_bits[15:0], 16'd0};
      FMT_FP16: early_value = half_value;
      default:  early_value = fp8_value;
    endcase
  end

  assign o_value = i_fmt == FMT_INT8 ? quant_value : early_value;

endmodule
