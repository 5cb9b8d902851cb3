// ============================================================================
// gsf_sram_1p_macro.v
// One SG13G2 single-port macro by table index
// ============================================================================

module gsf_sram_1p_macro #(
    parameter SELECT      = 0,
    parameter MACRO_DEPTH = 64,
    parameter MACRO_WIDTH = 64
) (
    input  wire                           clk,
    input  wire                           en,
    input  wire                           we,
    input  wire [$clog2(MACRO_DEPTH)-1:0] addr,
    input  wire [        MACRO_WIDTH-1:0] wdata,
    output wire [        MACRO_WIDTH-1:0] rdata
);

  localparam MACRO_AW = $clog2(MACRO_DEPTH);

  // The delay select is tied to 1 and the BIST port is unused. Bit masks
  // are all ones because the wrappers write whole words.
  generate
    case (SELECT)
      0: begin : gen_64x64
        RM_IHPSG13_1P_64x64_c2_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (en),
            .A_WEN      (we),
            .A_REN      (!we),
            .A_ADDR     (addr),
            .A_DIN      (wdata),
            .A_DLY      (1'b1),
            .A_DOUT     (rdata),
            .A_BM       ({MACRO_WIDTH{1'b1}}),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR({MACRO_AW{1'b0}}),
            .A_BIST_DIN ({MACRO_WIDTH{1'b0}}),
            .A_BIST_BM  ({MACRO_WIDTH{1'b0}})
        );
      end
      1: begin : gen_256x8
        RM_IHPSG13_1P_256x8_c3_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (en),
            .A_WEN      (we),
            .A_REN      (!we),
            .A_ADDR     (addr),
            .A_DIN      (wdata),
            .A_DLY      (1'b1),
            .A_DOUT     (rdata),
            .A_BM       ({MACRO_WIDTH{1'b1}}),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR({MACRO_AW{1'b0}}),
            .A_BIST_DIN ({MACRO_WIDTH{1'b0}}),
            .A_BIST_BM  ({MACRO_WIDTH{1'b0}})
        );
      end
      2: begin : gen_256x16
        RM_IHPSG13_1P_256x16_c2_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (en),
            .A_WEN      (we),
            .A_REN      (!we),
            .A_ADDR     (addr),
            .A_DIN      (wdata),
            .A_DLY      (1'b1),
            .A_DOUT     (rdata),
            .A_BM       ({MACRO_WIDTH{1'b1}}),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR({MACRO_AW{1'b0}}),
            .A_BIST_DIN ({MACRO_WIDTH{1'b0}}),
            .A_BIST_BM  ({MACRO_WIDTH{1'b0}})
        );
      end
      3: begin : gen_256x32
        RM_IHPSG13_1P_256x32_c2_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (en),
            .A_WEN      (we),
            .A_REN      (!we),
            .A_ADDR     (addr),
            .A_DIN      (wdata),
            .A_DLY      (1'b1),
            .A_DOUT     (rdata),
            .A_BM       ({MACRO_WIDTH{1'b1}}),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR({MACRO_AW{1'b0}}),
            .A_BIST_DIN ({MACRO_WIDTH{1'b0}}),
            .A_BIST_BM  ({MACRO_WIDTH{1'b0}})
        );
      end
      4: begin : gen_256x48
        RM_IHPSG13_1P_256x48_c2_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (en),
            .A_WEN      (we),
            .A_REN      (!we),
            .A_ADDR     (addr),
            .A_DIN      (wdata),
            .A_DLY      (1'b1),
            .A_DOUT     (rdata),
            .A_BM       ({MACRO_WIDTH{1'b1}}),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR({MACRO_AW{1'b0}}),
            .A_BIST_DIN ({MACRO_WIDTH{1'b0}}),
            .A_BIST_BM  ({MACRO_WIDTH{1'b0}})
        );
      end
      5: begin : gen_256x64
        RM_IHPSG13_1P_256x64_c2_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (en),
            .A_WEN      (we),
            .A_REN      (!we),
            .A_ADDR     (addr),
            .A_DIN      (wdata),
            .A_DLY      (1'b1),
            .A_DOUT     (rdata),
            .A_BM       ({MACRO_WIDTH{1'b1}}),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR({MACRO_AW{1'b0}}),
            .A_BIST_DIN ({MACRO_WIDTH{1'b0}}),
            .A_BIST_BM  ({MACRO_WIDTH{1'b0}})
        );
      end
      6: begin : gen_512x8
        RM_IHPSG13_1P_512x8_c3_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (en),
            .A_WEN      (we),
            .A_REN      (!we),
            .A_ADDR     (addr),
            .A_DIN      (wdata),
            .A_DLY      (1'b1),
            .A_DOUT     (rdata),
            .A_BM       ({MACRO_WIDTH{1'b1}}),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR({MACRO_AW{1'b0}}),
            .A_BIST_DIN ({MACRO_WIDTH{1'b0}}),
            .A_BIST_BM  ({MACRO_WIDTH{1'b0}})
        );
      end
      7: begin : gen_512x16
        RM_IHPSG13_1P_512x16_c2_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (en),
            .A_WEN      (we),
            .A_REN      (!we),
            .A_ADDR     (addr),
            .A_DIN      (wdata),
            .A_DLY      (1'b1),
            .A_DOUT     (rdata),
            .A_BM       ({MACRO_WIDTH{1'b1}}),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR({MACRO_AW{1'b0}}),
            .A_BIST_DIN ({MACRO_WIDTH{1'b0}}),
            .A_BIST_BM  ({MACRO_WIDTH{1'b0}})
        );
      end
      8: begin : gen_512x32
        RM_IHPSG13_1P_512x32_c2_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (en),
            .A_WEN      (we),
            .A_REN      (!we),
            .A_ADDR     (addr),
            .A_DIN      (wdata),
            .A_DLY      (1'b1),
            .A_DOUT     (rdata),
            .A_BM       ({MACRO_WIDTH{1'b1}}),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR({MACRO_AW{1'b0}}),
            .A_BIST_DIN ({MACRO_WIDTH{1'b0}}),
            .A_BIST_BM  ({MACRO_WIDTH{1'b0}})
        );
      end
      9: begin : gen_512x64
        RM_IHPSG13_1P_512x64_c2_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (en),
            .A_WEN      (we),
            .A_REN      (!we),
            .A_ADDR     (addr),
            .A_DIN      (wdata),
            .A_DLY      (1'b1),
            .A_DOUT     (rdata),
            .A_BM       ({MACRO_WIDTH{1'b1}}),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR({MACRO_AW{1'b0}}),
            .A_BIST_DIN ({MACRO_WIDTH{1'b0}}),
            .A_BIST_BM  ({MACRO_WIDTH{1'b0}})
        );
      end
      10: begin : gen_1024x8
        RM_IHPSG13_1P_1024x8_c2_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (en),
            .A_WEN      (we),
            .A_REN      (!we),
            .A_ADDR     (addr),
            .A_DIN      (wdata),
            .A_DLY      (1'b1),
            .A_DOUT     (rdata),
            .A_BM       ({MACRO_WIDTH{1'b1}}),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR({MACRO_AW{1'b0}}),
            .A_BIST_DIN ({MACRO_WIDTH{1'b0}}),
            .A_BIST_BM  ({MACRO_WIDTH{1'b0}})
        );
      end
      11: begin : gen_1024x16
        RM_IHPSG13_1P_1024x16_c2_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (en),
            .A_WEN      (we),
            .A_REN      (!we),
            .A_ADDR     (addr),
            .A_DIN      (wdata),
            .A_DLY      (1'b1),
            .A_DOUT     (rdata),
            .A_BM       ({MACRO_WIDTH{1'b1}}),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR({MACRO_AW{1'b0}}),
            .A_BIST_DIN ({MACRO_WIDTH{1'b0}}),
            .A_BIST_BM  ({MACRO_WIDTH{1'b0}})
        );
      end
      12: begin : gen_1024x32
        RM_IHPSG13_1P_1024x32_c2_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (en),
            .A_WEN      (we),
            .A_REN      (!we),
            .A_ADDR     (addr),
            .A_DIN      (wdata),
            .A_DLY      (1'b1),
            .A_DOUT     (rdata),
            .A_BM       ({MACRO_WIDTH{1'b1}}),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR({MACRO_AW{1'b0}}),
            .A_BIST_DIN ({MACRO_WIDTH{1'b0}}),
            .A_BIST_BM  ({MACRO_WIDTH{1'b0}})
        );
      end
      13: begin : gen_1024x64
        RM_IHPSG13_1P_1024x64_c2_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (en),
            .A_WEN      (we),
            .A_REN      (!we),
            .A_ADDR     (addr),
            .A_DIN      (wdata),
            .A_DLY      (1'b1),
            .A_DOUT     (rdata),
            .A_BM       ({MACRO_WIDTH{1'b1}}),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR({MACRO_AW{1'b0}}),
            .A_BIST_DIN ({MACRO_WIDTH{1'b0}}),
            .A_BIST_BM  ({MACRO_WIDTH{1'b0}})
        );
      end
      14: begin : gen_2048x64
        RM_IHPSG13_1P_2048x64_c2_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (en),
            .A_WEN      (we),
            .A_REN      (!we),
            .A_ADDR     (addr),
            .A_DIN      (wdata),
            .A_DLY      (1'b1),
            .A_DOUT     (rdata),
            .A_BM       ({MACRO_WIDTH{1'b1}}),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR({MACRO_AW{1'b0}}),
            .A_BIST_DIN ({MACRO_WIDTH{1'b0}}),
            .A_BIST_BM  ({MACRO_WIDTH{1'b0}})
        );
      end
      15: begin : gen_4096x8
        RM_IHPSG13_1P_4096x8_c3_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (en),
            .A_WEN      (we),
            .A_REN      (!we),
            .A_ADDR     (addr),
            .A_DIN      (wdata),
            .A_DLY      (1'b1),
            .A_DOUT     (rdata),
            .A_BM       ({MACRO_WIDTH{1'b1}}),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR({MACRO_AW{1'b0}}),
            .A_BIST_DIN ({MACRO_WIDTH{1'b0}}),
            .A_BIST_BM  ({MACRO_WIDTH{1'b0}})
        );
      end
      default:
      begin : gen_4096x16
        RM_IHPSG13_1P_4096x16_c3_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (en),
            .A_WEN      (we),
            .A_REN      (!we),
            .A_ADDR     (addr),
            .A_DIN      (wdata),
            .A_DLY      (1'b1),
            .A_DOUT     (rdata),
            .A_BM       ({MACRO_WIDTH{1'b1}}),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR({MACRO_AW{1'b0}}),
            .A_BIST_DIN ({MACRO_WIDTH{1'b0}}),
            .A_BIST_BM  ({MACRO_WIDTH{1'b0}})
        );
      end
    endcase
  endgenerate

endmodule
