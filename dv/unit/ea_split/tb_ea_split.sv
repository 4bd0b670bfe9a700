module tb_ea_split;

  localparam integer MAX_BLOCKS = 4096;
  `include "ea_bench.svh"

  localparam integer SET_WORDS = NFFT * 2;
  localparam integer NUM_WORDS = 4 * SET_WORDS;
  localparam integer WINDOW = 256;
  localparam real MERGED_MIN = 0.9;
  localparam real SPLIT_MAX = 0.3;
  localparam real COST_BOUND = 0.02;
  localparam real POWER_TOL = 0.05;
  localparam real SCALE = real'(1 << SYM_FRAC);
  localparam real STORE_ONE = real'(1 << (WST_W - 3));
  localparam integer BIAS = 1 << (WST_W - WM_W - 1);

  // Y row of W, overwritten for one clock to start the merge
  reg force_on = 1'b0;
  reg [WST_W-1:0] force_value[0:NUM_WORDS-1];

  genvar g;
  generate
    for (g = 2 * SET_WORDS; g < NUM_WORDS; g = g + 1) begin : g_force
      // the bin stores W as the xor of its value and its seed
      initial begin
        @(posedge force_on);
        force u_ea.u_coef.g_bin[(g%SET_WORDS)/2].u_bin.ea_coef_w_seed_xor[2*(g/SET_WORDS)+g%2] =
            force_value[g] ^ u_ea.u_coef.ea_coef_seed[WST_W*g+:WST_W];
        @(negedge force_on);
        release u_ea.u_coef.g_bin[(g%SET_WORDS)/2].u_bin.ea_coef_w_seed_xor[2*(g/SET_WORDS)+g%2];
      end
    end
  endgenerate

  function automatic real stored(input integer index);
    return real'($signed(u_ea.u_coef.ea_coef_w[index]) - BIAS) / STORE_ONE;
  endfunction

  function automatic logic [WST_W-1:0] to_store(input real v);
    return WST_W'($rtoi($floor(v * STORE_ONE + 0.5)) + BIAS);
  endfunction

  // Y row = X row + mix times the row that would complete it to a unitary W
  task automatic merge_rows(input real mix);
    for (int k = 0; k < NFFT; k++) begin
      real xx_re;
      real xx_im;
      real xy_re;
      real xy_im;
      xx_re = stored(2 * k);
      xx_im = stored(2 * k + 1);
      xy_re = stored(SET_WORDS + 2 * k);
      xy_im = stored(SET_WORDS + 2 * k + 1);
      force_value[2*SET_WORDS+2*k] = to_store(xx_re - mix * xy_re);
      force_value[2*SET_WORDS+2*k+1] = to_store(xx_im + mix * xy_im);
      force_value[3*SET_WORDS+2*k] = to_store(xy_re + mix * xx_re);
      force_value[3*SET_WORDS+2*k+1] = to_store(xy_im - mix * xx_im);
    end
  endtask

  real cost[0:MAX_BLOCKS-1];
  real power[0:MAX_BLOCKS-1];
  real rho[0:MAX_BLOCKS-1];
  integer out_count = 0;
  integer sat_count = 0;
  integer reseeds = 0;
  integer reseeds_early = 0;
  integer split_from = MAX_BLOCKS;

  // per-block CMA cost, power and correlation of the two outputs
  always @(posedge clk) begin
    if (rst_n && eq_valid) begin
      real c;
      real p;
      real px;
      real py;
      real cross_re;
      real cross_im;
      c = 0.0;
      p = 0.0;
      px = 0.0;
      py = 0.0;
      cross_re = 0.0;
      cross_im = 0.0;
      for (int i = 0; i < S; i++) begin
        real xr;
        real xi;
        real yr;
        real yi;
        xr = real'($signed(eq_x[2*SYM_W*i+:SYM_W])) / SCALE;
        xi = real'($signed(eq_x[2*SYM_W*i+SYM_W+:SYM_W])) / SCALE;
        yr = real'($signed(eq_y[2*SYM_W*i+:SYM_W])) / SCALE;
        yi = real'($signed(eq_y[2*SYM_W*i+SYM_W+:SYM_W])) / SCALE;
        c += (xr * xr + xi * xi - 1.0) ** 2 + (yr * yr + yi * yi - 1.0) ** 2;
        px += xr * xr + xi * xi;
        py += yr * yr + yi * yi;
        cross_re += xr * yr + xi * yi;
        cross_im += xi * yr - xr * yi;
      end
      cost[out_count]  = c / (2 * S);
      power[out_count] = (px + py) / (2 * S);
      rho[out_count]   = $sqrt((cross_re ** 2 + cross_im ** 2) / (px * py + 1e-30));
      out_count++;
    end
    if (rst_n && ea_sat) sat_count++;
    if (rst_n && ea_singular) begin
      if (out_count < split_from) reseeds_early++;
      else reseeds++;
    end
  end

  initial begin
    string dir;
    integer fd;
    integer converge_blocks;
    integer merge_blocks;
    integer split_blocks;
    integer mix_256;
    integer model_reseeds;
    integer blocks;
    real model_merged;
    real model_split;
    real model_cost;
    real merged;
    real split;
    real c_last;
    real p_last;
    bit ok;

    cfg_sing_thresh = 8'd0;

    if (!$value$plusargs("vecdir=%s", dir)) $fatal(1, "no +vecdir");
    fd = $fopen({dir, "/model.txt"}, "r");
    if ($fscanf(
            fd,
            "%d %d %d %d %f %f %f %d",
            converge_blocks,
            merge_blocks,
            split_blocks,
            mix_256,
            model_merged,
            model_split,
            model_cost,
            model_reseeds
        ) != 8)
      $fatal(1, "bad model.txt");
    $fclose(fd);
    blocks = converge_blocks + merge_blocks + split_blocks;
    read_spectra(dir, blocks);

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    for (int n = 0; n < blocks; n++) begin
      // the merge starts from a Y row close to the X row, with the singularity check off
      if (n == converge_blocks) begin
        cd_valid <= 1'b0;
        @(negedge clk);
        merge_rows(real'(mix_256) / 256.0);
        force_on = 1'b1;
        @(negedge clk);
        force_on = 1'b0;
      end
      if (n == converge_blocks + merge_blocks) begin
        cfg_sing_thresh <= 8'd32;
        split_from = out_count;
      end
      send_block(n);
    end
    cd_valid <= 1'b0;
    repeat (80) @(posedge clk);

    merged = 0.0;
    split  = 0.0;
    c_last = 0.0;
    p_last = 0.0;
    for (int n = 0; n < WINDOW; n++) begin
      merged += rho[split_from-WINDOW+n] / WINDOW;
      split += rho[out_count-WINDOW+n] / WINDOW;
      c_last += cost[out_count-WINDOW+n] / WINDOW;
      p_last += power[out_count-WINDOW+n] / WINDOW;
    end
    $display(
        "blocks %0d, merge from block %0d with %0d/256 of the orthogonal row, check on from block %0d",
        out_count, converge_blocks, mix_256, split_from);
    $display(
        "output correlation merged %.4f (model %.4f, at least %.2f), after the split %.4f (model %.4f, below %.2f)",
        merged, model_merged, MERGED_MIN, split, model_split, SPLIT_MAX);
    $display("CMA cost over the last %0d blocks %.4f (model %.4f, bound %.3f), power %.4f", WINDOW,
             c_last, model_cost, COST_BOUND, p_last);
    $display("re-seeds %0d before the check was on, %0d after (model %0d), ea_sat pulses %0d",
             reseeds_early, reseeds, model_reseeds, sat_count);

    ok = 1;
    if (out_count != blocks) ok = 0;
    if (!(merged > MERGED_MIN)) ok = 0;
    if (!(split < SPLIT_MAX)) ok = 0;
    if (!(c_last < COST_BOUND)) ok = 0;
    if (p_last < 1.0 - POWER_TOL || p_last > 1.0 + POWER_TOL) ok = 0;
    if (reseeds_early != 0 || reseeds < 1) ok = 0;
    if (ok) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
