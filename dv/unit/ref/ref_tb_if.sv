// Clock and reset of the refresh guard unit testbench.
interface ref_tb_if;
  logic clk;
  logic rst_n;
endinterface
