module kb_ram_1r1w #(
    parameter integer AW = 6,
    parameter integer DW = 32
) (
    input  wire          clk,
    input  wire          we,
    input  wire [AW-1:0] waddr,
    input  wire [DW-1:0] wdata,
    input  wire          re,
    input  wire [AW-1:0] raddr,
    output wire [DW-1:0] rdata
);

  localparam integer BITS = DW << AW;
  localparam integer FLOP_BITS = 4096;

  // macro shape by depth: fakeregfile_32x46, 64x64 or 128x64
  localparam integer MACRO_AW = (AW <= 5) ? 5 : (AW == 6) ? 6 : 7;
  localparam integer MACRO_DW = (AW <= 5) ? 46 : 64;
  localparam integer COLS = (DW + MACRO_DW - 1) / MACRO_DW;
  localparam integer ROW_BITS = (AW > MACRO_AW) ? AW - MACRO_AW : 1;
  localparam integer ROWS = (AW > MACRO_AW) ? (1 << (AW - MACRO_AW)) : 1;
  localparam integer PAD_W = COLS * MACRO_DW;

  generate
    if (BITS <= FLOP_BITS) begin : g_flops
      kb_ram_1r1w_model #(
          .AW(AW),
          .DW(DW)
      ) u_mem (
          .clk(clk),
          .we(we),
          .waddr(waddr),
          .wdata(wdata),
          .re(re),
          .raddr(raddr),
          .rdata(rdata)
      );
    end else begin : g_macro
      wire [PAD_W-1:0] ram_wdata;
      wire [MACRO_AW-1:0] ram_waddr = waddr[MACRO_AW-1:0];
      wire [MACRO_AW-1:0] ram_raddr = raddr[MACRO_AW-1:0];
      wire [ROWS*PAD_W-1:0] ram_rdata;
      wire [ROWS-1:0] ram_we;
      wire [ROWS-1:0] ram_re;
      wire [ROW_BITS-1:0] ram_row;

      // unused macro columns are written with zeros
      if (PAD_W > DW) begin : g_pad
        assign ram_wdata = {{(PAD_W - DW) {1'b0}}, wdata};
      end else begin : g_full
        assign ram_wdata = wdata;
      end

      // row select, registered with the read to steer the output mux
      if (ROWS > 1) begin : g_rows
        wire [ROW_BITS-1:0] ram_wrow = waddr[AW-1:MACRO_AW];
        wire [ROW_BITS-1:0] ram_rrow = raddr[AW-1:MACRO_AW];
        reg  [ROW_BITS-1:0] ram_row_q;
        genvar r;
        for (r = 0; r < ROWS; r = r + 1) begin : g_select
          assign ram_we[r] = we & (ram_wrow == r);
          assign ram_re[r] = re & (ram_rrow == r);
        end
        always @(posedge clk) begin
          if (re) begin
            ram_row_q <= ram_rrow;
          end
        end
        assign ram_row = ram_row_q;
      end else begin : g_one_row
        assign ram_we  = we;
        assign ram_re  = re;
        assign ram_row = 1'b0;
      end

      assign rdata = ram_rdata[ram_row*PAD_W+:DW];

      // macro array
      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          if (MACRO_AW == 5) begin : g_rf32x46
            fakeregfile_32x46 u_macro (
                .rclk(clk),
                .wclk(clk),
                .wen_in(ram_we[row]),
                .ren_in(ram_re[row]),
                .waddr_in(ram_waddr),
                .raddr_in(ram_raddr),
                .wdata_in(ram_wdata[col*MACRO_DW+:MACRO_DW]),
                .wmask_in({MACRO_DW{1'b1}}),
                .rdata_out(ram_rdata[(row*COLS+col)*MACRO_DW+:MACRO_DW])
            );
          end else if (MACRO_AW == 6) begin : g_rf64x64
            fakeregfile_64x64 u_macro (
                .rclk(clk),
                .wclk(clk),
                .wen_in(ram_we[row]),
                .ren_in(ram_re[row]),
                .waddr_in(ram_waddr),
                .raddr_in(ram_raddr),
                .wdata_in(ram_wdata[col*MACRO_DW+:MACRO_DW]),
                .wmask_in({MACRO_DW{1'b1}}),
                .rdata_out(ram_rdata[(row*COLS+col)*MACRO_DW+:MACRO_DW])
            );
          end else begin : g_rf128x64
            fakeregfile_128x64 u_macro (
                .rclk(clk),
                .wclk(clk),
                .wen_in(ram_we[row]),
                .ren_in(ram_re[row]),
                .waddr_in(ram_waddr),
                .raddr_in(ram_raddr),
                .wdata_in(ram_wdata[col*MACRO_DW+:MACRO_DW]),
                .wmask_in({MACRO_DW{1'b1}}),
                .rdata_out(ram_rdata[(row*COLS+col)*MACRO_DW+:MACRO_DW])
            );
          end
        end
      end
    end
  endgenerate

endmodule
