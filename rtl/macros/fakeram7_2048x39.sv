module fakeram7_2048x39 (
  input  logic             clk,
  input  logic             ce_in,
  input  logic             we_in,
  input  logic [10:0]       addr_in,
  input  logic [38:0]     wd_in,
  output logic [38:0]     rd_out
);

  logic [38:0] mem[2048];

  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

`ifndef SYNTHESIS
  // testbench backdoor, called from C++ after svSetScope on one instance
  export "DPI-C" function fakeram7_2048x39_read;
  export "DPI-C" function fakeram7_2048x39_flip;

  function automatic longint fakeram7_2048x39_read(input int addr);
    return longint'(mem[addr[10:0]]);
  endfunction

  function automatic void fakeram7_2048x39_flip(input int addr, input longint mask);
    mem[addr[10:0]] = mem[addr[10:0]] ^ mask[38:0];
  endfunction
`endif

endmodule
