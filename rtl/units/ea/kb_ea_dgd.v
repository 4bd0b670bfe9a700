module kb_ea_dgd (
    clk,
    rst_n,
    moments_valid,
    energy,
    weighted,
    squared,
    dgd
);

  localparam integer E_W = 32;
  localparam integer M1_W = 36;
  localparam integer M2_W = 40;
  localparam integer FRAC = 16;
  localparam integer Q_W = 25;
  localparam integer NUM_W = M2_W + FRAC;
  localparam integer ROOT_W = 13;
  localparam integer COUNT_W = 5;
  localparam integer DGD_W = 16;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_DIVIDE = 2'd1;
  localparam [1:0] ST_SQUARE = 2'd2;
  localparam [1:0] ST_ROOT = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire moments_valid;
  input wire [E_W-1:0] energy;
  input wire [M1_W-1:0] weighted;
  input wire [M2_W-1:0] squared;
  output reg [DGD_W-1:0] dgd;

  // mean and mean square of the tap position, by restoring division one bit a clock
  reg [1:0] ea_dgd_state;
  reg [COUNT_W-1:0] ea_dgd_count;
  reg [NUM_W-1:0] ea_dgd_rem1;
  reg [NUM_W-1:0] ea_dgd_rem2;
  reg [NUM_W-1:0] ea_dgd_divisor;
  reg [Q_W-1:0] ea_dgd_mean;
  reg [Q_W-1:0] ea_dgd_square;
  reg [Q_W-1:0] ea_dgd_var;
  reg [ROOT_W-1:0] ea_dgd_root;

  wire [M1_W-1:0] ea_dgd_offset = weighted[M1_W-1] ? -weighted : weighted;
  wire ea_dgd_take1 = (ea_dgd_rem1 >= ea_dgd_divisor);
  wire ea_dgd_take2 = (ea_dgd_rem2 >= ea_dgd_divisor);
  // only the bits of the mean square that meet the variance are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*Q_W-1:0] ea_dgd_mean_sq = ea_dgd_mean * ea_dgd_mean;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [Q_W-1:0] ea_dgd_mean_term = ea_dgd_mean_sq[FRAC+:Q_W];
  wire [ROOT_W-1:0] ea_dgd_trial = ea_dgd_root | ({{(ROOT_W - 1) {1'b0}}, 1'b1} << ea_dgd_count);
  wire [2*ROOT_W-1:0] ea_dgd_trial_sq = ea_dgd_trial * ea_dgd_trial;
  wire ea_dgd_fits = ({{(2 * ROOT_W - Q_W) {1'b0}}, ea_dgd_var} >= ea_dgd_trial_sq);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ea_dgd_state <= ST_IDLE;
      ea_dgd_count <= {COUNT_W{1'b0}};
      ea_dgd_rem1 <= {NUM_W{1'b0}};
      ea_dgd_rem2 <= {NUM_W{1'b0}};
      ea_dgd_divisor <= {NUM_W{1'b0}};
      ea_dgd_mean <= {Q_W{1'b0}};
      ea_dgd_square <= {Q_W{1'b0}};
      ea_dgd_var <= {Q_W{1'b0}};
      ea_dgd_root <= {ROOT_W{1'b0}};
      dgd <= {DGD_W{1'b0}};
    end else begin
      case (ea_dgd_state)
        ST_IDLE: begin
          if (moments_valid && energy != 0) begin
            ea_dgd_state <= ST_DIVIDE;
            ea_dgd_count <= Q_W[COUNT_W-1:0] - 1'b1;
            ea_dgd_rem1 <= {{(NUM_W - M1_W - FRAC) {1'b0}}, ea_dgd_offset, {FRAC{1'b0}}};
            ea_dgd_rem2 <= {squared, {FRAC{1'b0}}};
            ea_dgd_divisor <= {{(NUM_W - E_W) {1'b0}}, energy} << (Q_W - 1);
            ea_dgd_mean <= {Q_W{1'b0}};
            ea_dgd_square <= {Q_W{1'b0}};
          end
        end

        ST_DIVIDE: begin
          if (ea_dgd_take1) begin
            ea_dgd_rem1 <= ea_dgd_rem1 - ea_dgd_divisor;
          end
          if (ea_dgd_take2) begin
            ea_dgd_rem2 <= ea_dgd_rem2 - ea_dgd_divisor;
          end
          ea_dgd_mean <= {ea_dgd_mean[Q_W-2:0], ea_dgd_take1};
          ea_dgd_square <= {ea_dgd_square[Q_W-2:0], ea_dgd_take2};
          ea_dgd_divisor <= ea_dgd_divisor >> 1;
          ea_dgd_count <= ea_dgd_count - 1'b1;
          if (ea_dgd_count == 0) begin
            ea_dgd_state <= ST_SQUARE;
          end
        end

        // variance, clamped at zero against rounding
        ST_SQUARE: begin
          ea_dgd_var <= (ea_dgd_square > ea_dgd_mean_term) ? ea_dgd_square - ea_dgd_mean_term :
              {Q_W{1'b0}};
          ea_dgd_root <= {ROOT_W{1'b0}};
          ea_dgd_count <= ROOT_W[COUNT_W-1:0] - 1'b1;
          ea_dgd_state <= ST_ROOT;
        end

        ST_ROOT: begin
          if (ea_dgd_fits) begin
            ea_dgd_root <= ea_dgd_trial;
          end
          ea_dgd_count <= ea_dgd_count - 1'b1;
          if (ea_dgd_count == 0) begin
            ea_dgd_state <= ST_IDLE;
            dgd <= {{(DGD_W - ROOT_W) {1'b0}}, ea_dgd_fits ? ea_dgd_trial : ea_dgd_root};
          end
        end

        default: begin
          ea_dgd_state <= ST_IDLE;
        end
      endcase
    end
  end

endmodule
