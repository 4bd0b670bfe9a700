module kb_cordic #(
    parameter integer W         = 16,
    parameter integer PW        = 16,
    parameter integer VECTORING = 0
) (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          in_valid,
    input  wire [ W-1:0] x_in,
    input  wire [ W-1:0] y_in,
    input  wire [PW-1:0] z_in,
    output wire          out_valid,
    output reg  [ W-1:0] x_out,
    output reg  [ W-1:0] y_out,
    output reg  [PW-1:0] z_out
);

  // iteration count and guard bits
  localparam integer ITERATIONS = W + 2;
  localparam integer STAGES = (ITERATIONS + 1) / 2;
  localparam integer X_GUARD = 5;
  localparam integer X_W = W + 2 + X_GUARD;
  localparam integer Z_GUARD = 4;
  localparam integer Z_W = PW + Z_GUARD;
  localparam integer GAIN_FRAC = W + 4;
  localparam integer PROD_W = X_W + GAIN_FRAC + 1;
  localparam integer LATENCY = STAGES + 3;

  localparam real TWO_PI = 6.283185307179586;
  localparam integer GAIN = $rtoi(0.6072529350088813 * (2.0 ** GAIN_FRAC) + 0.5);
  localparam [Z_W-1:0] HALF_TURN = {1'b1, {(Z_W - 1) {1'b0}}};

  // atan(2^-i) in units of 2^-Z_W turn, split so that each part fits an integer
  function [63:0] atan_turn;
    input integer i;
    integer high;
    integer low;
    begin
      high = $rtoi($floor($atan(2.0 ** (-i)) / TWO_PI * (2.0 ** (Z_W - 24))));
      low = $rtoi(
          $floor($atan(2.0 ** (-i)) / TWO_PI * (2.0 ** Z_W) - $itor(high) * (2.0 ** 24) + 0.5));
      atan_turn = ({32'd0, high} << 24) + {32'd0, low};
    end
  endfunction

  // quadrant pre-rotation
  wire signed [X_W-1:0] cordic_x_ext = {{2{x_in[W-1]}}, x_in, {X_GUARD{1'b0}}};
  wire signed [X_W-1:0] cordic_y_ext = {{2{y_in[W-1]}}, y_in, {X_GUARD{1'b0}}};
  wire [Z_W-1:0] cordic_z_ext = {z_in, {Z_GUARD{1'b0}}};
  reg signed [X_W-1:0] cordic_s0_x;
  reg signed [X_W-1:0] cordic_s0_y;
  reg [Z_W-1:0] cordic_s0_z;

  generate
    if (VECTORING != 0) begin : g_pre_vector
      // a vector in the left half plane is turned by half a turn first
      always @(posedge clk) begin
        if (x_in[W-1]) begin
          cordic_s0_x <= -cordic_x_ext;
          cordic_s0_y <= -cordic_y_ext;
          cordic_s0_z <= cordic_z_ext + HALF_TURN;
        end else begin
          cordic_s0_x <= cordic_x_ext;
          cordic_s0_y <= cordic_y_ext;
          cordic_s0_z <= cordic_z_ext;
        end
      end
    end else begin : g_pre_rotate
      // nearest quarter turn, leaving at most an eighth for the iterations
      wire [1:0] cordic_quadrant = cordic_z_ext[Z_W-1:Z_W-2] + {1'b0, cordic_z_ext[Z_W-3]};
      always @(posedge clk) begin
        cordic_s0_z <= {cordic_z_ext[Z_W-1:Z_W-2] - cordic_quadrant, cordic_z_ext[Z_W-3:0]};
        case (cordic_quadrant)
          2'd0: begin
            cordic_s0_x <= cordic_x_ext;
            cordic_s0_y <= cordic_y_ext;
          end
          2'd1: begin
            cordic_s0_x <= -cordic_y_ext;
            cordic_s0_y <= cordic_x_ext;
          end
          2'd2: begin
            cordic_s0_x <= -cordic_x_ext;
            cordic_s0_y <= -cordic_y_ext;
          end
          default: begin
            cordic_s0_x <= cordic_y_ext;
            cordic_s0_y <= -cordic_x_ext;
          end
        endcase
      end
    end
  endgenerate

  // iterations, two per register stage
  wire [X_W-1:0] cordic_x[0:ITERATIONS];
  wire [X_W-1:0] cordic_y[0:ITERATIONS];
  wire [Z_W-1:0] cordic_z[0:ITERATIONS];

  assign cordic_x[0] = cordic_s0_x;
  assign cordic_y[0] = cordic_s0_y;
  assign cordic_z[0] = cordic_s0_z;

  genvar i;
  generate
    for (i = 0; i < ITERATIONS; i = i + 1) begin : g_iter
      localparam [63:0] ANGLE_WIDE = atan_turn(i);
      localparam [Z_W-1:0] ANGLE = ANGLE_WIDE[Z_W-1:0];
      wire signed [X_W-1:0] x_shift = $signed(cordic_x[i]) >>> i;
      wire signed [X_W-1:0] y_shift = $signed(cordic_y[i]) >>> i;
      wire up = (VECTORING != 0) ? cordic_y[i][X_W-1] : ~cordic_z[i][Z_W-1];
      wire [X_W-1:0] x_next = up ? cordic_x[i] - y_shift : cordic_x[i] + y_shift;
      wire [X_W-1:0] y_next = up ? cordic_y[i] + x_shift : cordic_y[i] - x_shift;
      wire [Z_W-1:0] z_next = up ? cordic_z[i] - ANGLE : cordic_z[i] + ANGLE;

      if ((i % 2 == 1) || (i == ITERATIONS - 1)) begin : g_reg
        reg [X_W-1:0] x_q;
        reg [X_W-1:0] y_q;
        reg [Z_W-1:0] z_q;
        always @(posedge clk) begin
          x_q <= x_next;
          y_q <= y_next;
          z_q <= z_next;
        end
        assign cordic_x[i+1] = x_q;
        assign cordic_y[i+1] = y_q;
        assign cordic_z[i+1] = z_q;
      end else begin : g_comb
        assign cordic_x[i+1] = x_next;
        assign cordic_y[i+1] = y_next;
        assign cordic_z[i+1] = z_next;
      end
    end
  endgenerate

  // gain compensation
  reg signed [PROD_W-1:0] cordic_mul_x;
  reg signed [PROD_W-1:0] cordic_mul_y;
  reg [Z_W-1:0] cordic_mul_z;

  always @(posedge clk) begin
    cordic_mul_x <= $signed(cordic_x[ITERATIONS]) * $signed({1'b0, GAIN[GAIN_FRAC:0]});
    cordic_mul_y <= $signed(cordic_y[ITERATIONS]) * $signed({1'b0, GAIN[GAIN_FRAC:0]});
    cordic_mul_z <= cordic_z[ITERATIONS];
  end

  // round and saturate
  wire [W-1:0] cordic_round_x;
  wire [W-1:0] cordic_round_y;
  wire [PW-1:0] cordic_round_z = cordic_mul_z[Z_W-1:Z_GUARD] + {{(PW - 1) {1'b0}}, cordic_mul_z[Z_GUARD-1]};

  // the magnitude saturates silently, the ports have no flag for it
  /* verilator lint_off UNUSEDSIGNAL */
  wire cordic_sat_x;
  wire cordic_sat_y;
  /* verilator lint_on UNUSEDSIGNAL */

  kb_round_sat #(
      .IN_W (PROD_W),
      .OUT_W(W),
      .SHIFT(GAIN_FRAC + X_GUARD)
  ) u_round_x (
      .din (cordic_mul_x),
      .dout(cordic_round_x),
      .sat (cordic_sat_x)
  );

  kb_round_sat #(
      .IN_W (PROD_W),
      .OUT_W(W),
      .SHIFT(GAIN_FRAC + X_GUARD)
  ) u_round_y (
      .din (cordic_mul_y),
      .dout(cordic_round_y),
      .sat (cordic_sat_y)
  );

  always @(posedge clk) begin
    x_out <= cordic_round_x;
    y_out <= cordic_round_y;
    z_out <= cordic_round_z;
  end

  // valid pipeline
  reg [LATENCY-1:0] cordic_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cordic_valid <= {LATENCY{1'b0}};
    end else begin
      cordic_valid <= {cordic_valid[LATENCY-2:0], in_valid};
    end
  end

  assign out_valid = cordic_valid[LATENCY-1];

endmodule
