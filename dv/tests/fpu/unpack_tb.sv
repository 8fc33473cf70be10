module unpack_tb;
  import msm_pkg::*;

  localparam int OFFSETS = 32;
  localparam int CODES = 256;
  localparam int ENTRIES = 2 * OFFSETS * CODES;

  logic [            31:0] table_value[ENTRIES];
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

  // every word of the table, in order, or the test stops
  task automatic load_table(string path);
    int    fd;
    int    count;
    string text;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open FP8 table %s", path);
    count = 0;
    while ($fgets(
        text, fd
    ) != 0) begin
      logic [31:0] word;
      if (text.len() < 8 || text.substr(0, 1) == "//") continue;
      if ($sscanf(text, "%h", word) != 1 || count >= ENTRIES) begin
        $fatal(1, "FP8 table %s: bad line %0d", path, count);
      end
      table_value[count] = word;
      count++;
    end
    $fclose(fd);
    if (count != ENTRIES) $fatal(1, "FP8 table %s holds %0d words, not %0d", path, count, ENTRIES);
  endtask

  initial begin
    string path;
    int    errors;
    int    checked;
    errors  = 0;
    checked = 0;
    if (!$value$plusargs("table=%s", path)) $fatal(1, "no +table= given");
    load_table(path);

    for (int format = 0; format < 2; format++) begin
      for (int k = -OFFSETS / 2; k < OFFSETS / 2; k++) begin
        for (int byte_value = 0; byte_value < CODES; byte_value++) begin
          logic [31:0] want;
          fmt    = format == 0 ? FMT_E4M3 : FMT_E5M2;
          offset = EXP_OFFSET_W'(k);
          code   = 8'(byte_value);
          #1;
          want = table_value[(format*OFFSETS+k+OFFSETS/2)*CODES+byte_value];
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
             errors == 0 && checked == ENTRIES ? "pass" : "FAIL");
    if (errors != 0 || checked != ENTRIES) $fatal(1, "fp8 unpack test failed");
    $finish;
  end

endmodule
