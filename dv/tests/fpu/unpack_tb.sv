module unpack_tb;
  import msm_pkg::*;

  `include "fp8_table.svh"

  fmt_e                    fmt;
  logic [             7:0] code;
  logic [EXP_OFFSET_W-1:0] offset;
  logic [            31:0] value;

  msm_fp_unpack dut (
      .i_fmt       (fmt),
      .i_bits      (32'h1234_5678),
      .i_byte      (code),
      .i_scale     (16'h3C00),
      .i_exp_offset(offset),
      .o_value     (value)
  );

  initial begin
    string path;
    int    errors;
    int    checked;
    errors  = 0;
    checked = 0;
    if (!$value$plusargs("table=%s", path)) $fatal(1, "no +table= given");
    load_fp8_table(path);

    for (int format = 0; format < 2; format++) begin
      for (int k = -FP8_OFFSETS / 2; k < FP8_OFFSETS / 2; k++) begin
        for (int byte_value = 0; byte_value < FP8_CODES; byte_value++) begin
          logic [31:0] want;
          fmt    = format == 0 ? FMT_E4M3 : FMT_E5M2;
          offset = EXP_OFFSET_W'(k);
          code   = 8'(byte_value);
          #1;
          want = fp8_to_f32(fmt, offset, code);
          checked++;
          if (value !== want) begin
            errors++;
            if (errors <= 20) begin
              $display("%s byte %02h k %0d: %08h, expected %08h", fmt.name(), code, k, value, want);
            end
          end
        end
      end
    end

    $display("fp8 unpack: %0d encodings checked, %0d wrong: %s", checked, errors,
             errors == 0 && checked == FP8_ENTRIES ? "pass" : "FAIL");
    if (errors != 0 || checked != FP8_ENTRIES) $fatal(1, "fp8 unpack test failed");
    $finish;
  end

endmodule
