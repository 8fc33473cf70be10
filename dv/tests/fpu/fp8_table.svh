  // FP32 value of every FP8 byte at every exponent offset, from the table
  // that dv/py/fp8_table.py writes with ml_dtypes
  localparam int FP8_OFFSETS = 32;
  localparam int FP8_CODES = 256;
  localparam int FP8_ENTRIES = 2 * FP8_OFFSETS * FP8_CODES;

  logic [31:0] fp8_table[FP8_ENTRIES];

  function automatic logic [31:0] fp8_to_f32(fmt_e fmt, logic [EXP_OFFSET_W-1:0] offset,
                                             logic [7:0] code);
    int format;
    format = fmt == FMT_E5M2 ? 1 : 0;
    return fp8_table[(format*FP8_OFFSETS+$signed(offset)+FP8_OFFSETS/2)*FP8_CODES+int'(code)];
  endfunction

  // every word of the table, in order, or the test stops
  task automatic load_fp8_table(string path);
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
      if ($sscanf(text, "%h", word) != 1 || count >= FP8_ENTRIES) begin
        $fatal(1, "FP8 table %s: bad line %0d", path, count);
      end
      fp8_table[count] = word;
      count++;
    end
    $fclose(fd);
    if (count != FP8_ENTRIES) begin
      $fatal(1, "FP8 table %s holds %0d words, not %0d", path, count, FP8_ENTRIES);
    end
  endtask
