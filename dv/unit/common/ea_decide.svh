  // needs ea_bench.svh and a FORMAT parameter above it
  localparam integer MAX_RETURN = 63;
  localparam real SCALE = real'(1 << SYM_FRAC);

  integer dd_return = 39;

  // decision words on their way back, one slot per clock
  reg [MAX_RETURN-1:0] ret_valid = '0;
  reg [SYM_BUS_W-1:0] ret_x[0:MAX_RETURN-1];
  reg [SYM_BUS_W-1:0] ret_y[0:MAX_RETURN-1];

  function automatic logic [SYM_W-1:0] to_word(input real v);
    integer q;
    q = $rtoi($floor(v * SCALE + 0.5));
    if (q > (1 << (SYM_W - 1)) - 1) q = (1 << (SYM_W - 1)) - 1;
    if (q < -(1 << (SYM_W - 1))) q = -(1 << (SYM_W - 1));
    return q[SYM_W-1:0];
  endfunction

  function automatic real symbol(input logic [SYM_BUS_W-1:0] y, input integer i,
                                 input integer part);
    return real'($signed(y[2*SYM_W*i+SYM_W*part+:SYM_W])) / SCALE;
  endfunction

  // phase of the fourth power, a quarter turn wide
  function automatic real block_phase(input logic [SYM_BUS_W-1:0] y);
    real acc_re;
    real acc_im;
    acc_re = 0.0;
    acc_im = 0.0;
    for (int i = 0; i < S; i++) begin
      real a2;
      real b2;
      a2 = symbol(y, i, 0) ** 2 - symbol(y, i, 1) ** 2;
      b2 = 2.0 * symbol(y, i, 0) * symbol(y, i, 1);
      acc_re -= a2 * a2 - b2 * b2;
      acc_im -= 2.0 * a2 * b2;
    end
    return $atan2(acc_im, acc_re) / 4.0;
  endfunction

  // nearest level of one rotated component, QPSK or 16QAM
  function automatic real level(input real v);
    real q;
    if (FORMAT == FMT_QAM16) begin
      q = 2.0 * $floor(v * $sqrt(10.0) / 2.0) + 1.0;
      if (q > 3.0) q = 3.0;
      if (q < -3.0) q = -3.0;
      return q / $sqrt(10.0);
    end
    return (v >= 0.0 ? 1.0 : -1.0) / $sqrt(2.0);
  endfunction

  // decisions with the carrier phase put back
  task automatic decide(input logic [SYM_BUS_W-1:0] y, input real theta,
                        output logic [SYM_BUS_W-1:0] d, inout real err, inout real pwr);
    for (int i = 0; i < S; i++) begin
      real c;
      real s;
      real re;
      real im;
      real dr;
      real di;
      real out_re;
      real out_im;
      c = $cos(theta);
      s = $sin(theta);
      re = symbol(y, i, 0);
      im = symbol(y, i, 1);
      dr = level(re * c + im * s);
      di = level(im * c - re * s);
      out_re = dr * c - di * s;
      out_im = di * c + dr * s;
      d[2*SYM_W*i+:SYM_W] = to_word(out_re);
      d[2*SYM_W*i+SYM_W+:SYM_W] = to_word(out_im);
      err += (re - out_re) ** 2 + (im - out_im) ** 2;
      pwr += re * re + im * im;
    end
  endtask

  // one clock of the return path, called once a clock from the test's clocked block
  task automatic return_step(input bit take, input logic [SYM_BUS_W-1:0] dx,
                             input logic [SYM_BUS_W-1:0] dy);
    for (int i = 0; i < MAX_RETURN - 1; i++) begin
      ret_x[i] <= ret_x[i+1];
      ret_y[i] <= ret_y[i+1];
    end
    if (take) begin
      ret_x[dd_return-1] <= dx;
      ret_y[dd_return-1] <= dy;
    end
    ret_valid <= (ret_valid >> 1) | (take ? (MAX_RETURN'(1) << (dd_return - 1)) : '0);
  endtask

  always @(*) begin
    fs_dd_valid = ret_valid[0];
    fs_dd_x = ret_x[0];
    fs_dd_y = ret_y[0];
  end
