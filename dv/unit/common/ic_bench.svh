  localparam int S = 32;
  localparam int SPC = 2 * S;

  logic clk = 0;
  logic rst_n = 0;
  logic run = 0;
  logic adc_valid = 0;
  logic [8*SPC-1:0] adc[4];
  logic [15:0] cfg_skew_int;
  logic [31:0] cfg_skew_frac;
  logic [3:0] cfg_dc_shift;
  logic [3:0] cfg_agc_shift;
  logic [3:0] cfg_gs_shift;
  logic ic_valid;
  logic [2*12*SPC-1:0] ic_x, ic_y;
  logic ic_underrun, ic_sat;

  always #1.3 clk = ~clk;

  kb_ic #(
      .SYMS_PER_CLK(S)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .run(run),
      .cfg_skew_int(cfg_skew_int),
      .cfg_skew_frac(cfg_skew_frac),
      .cfg_dc_shift(cfg_dc_shift),
      .cfg_agc_shift(cfg_agc_shift),
      .cfg_gs_shift(cfg_gs_shift),
      .adc_valid(adc_valid),
      .adc_xi(adc[0]),
      .adc_xq(adc[1]),
      .adc_yi(adc[2]),
      .adc_yq(adc[3]),
      .ic_valid(ic_valid),
      .ic_x(ic_x),
      .ic_y(ic_y),
      .ic_underrun(ic_underrun),
      .ic_sat(ic_sat)
  );
