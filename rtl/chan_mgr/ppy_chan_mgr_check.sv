// Loop settings check of the channel manager.
//
// Works out tcoh_samples = len x spc x tcoh and each bandwidth x tcoh_samples
// on one shared adder, most significant multiplier bit first, and compares
// them against the tcoh and Bn.T limits. A check takes 39 clocks from start,
// and the results hold until the next start.
module ppy_chan_mgr_check
  import ppy_pkg::*;
(
    input logic core_clk,
    input logic core_rst_n,

    input logic                start,
    input logic [  CHIP_W-1:0] len,
    input logic [SPC_IN_W-1:0] spc,
    input logic [  TCOH_W-1:0] tcoh,
    input logic [    BW_W-1:0] pll_bw,
    input logic [    BW_W-1:0] fll_bw,
    input logic [    BW_W-1:0] dll_bw,

    output logic                      valid,
    output logic                      tcoh_bad,
    output logic                      bandwidth_bad,
    output logic [TCOH_SAMPLES_W-1:0] tcoh_samples
);

  localparam int PRODUCT_W = BW_W + TCOH_SAMPLES_W;
  localparam int TCOH_PRODUCT_W = CHIP_W + SPC_IN_W + TCOH_W;
  localparam int MAX_BW_PRODUCT = 163_680_000;
  localparam int COUNT_W = 3;

  typedef enum logic [2:0] {
    CHECK_IDLE,
    CHECK_SPC,
    CHECK_TCOH,
    CHECK_PLL,
    CHECK_FLL,
    CHECK_DLL
  } check_step_e;

  check_step_e                      step_q;
  logic        [       COUNT_W-1:0] count_q;
  logic        [     PRODUCT_W-1:0] acc_q;
  logic        [TCOH_PRODUCT_W-1:0] multiplicand_q;
  logic        [          BW_W-1:0] multiplier_q;
  logic        [     PRODUCT_W-1:0] acc_next;
  logic                             last_bit;

  // Shift and add
  assign acc_next = (acc_q << 1) + (multiplier_q[BW_W-1] ? PRODUCT_W'(multiplicand_q) : '0);
  assign last_bit = count_q == '0;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      step_q  <= CHECK_IDLE;
      count_q <= '0;
      valid   <= 1'b0;
    end else if (start) begin
      step_q  <= CHECK_SPC;
      count_q <= COUNT_W'(SPC_IN_W - 1);
      valid   <= 1'b0;
    end else if (step_q != CHECK_IDLE) begin
      count_q <= count_q - 1'b1;
      if (last_bit) begin
        count_q <= COUNT_W'(BW_W - 1);
        case (step_q)
          CHECK_SPC:  step_q <= CHECK_TCOH;
          CHECK_TCOH: step_q <= CHECK_PLL;
          CHECK_PLL:  step_q <= CHECK_FLL;
          CHECK_FLL:  step_q <= CHECK_DLL;
          default: begin
            step_q <= CHECK_IDLE;
            valid  <= 1'b1;
          end
        endcase
      end
    end
  end

  // Operands of each product
  always_ff @(posedge core_clk) begin
    if (start) begin
      acc_q <= '0;
      multiplicand_q <= TCOH_PRODUCT_W'(len);
      multiplier_q <= {spc, (BW_W - SPC_IN_W)'(0)};
      bandwidth_bad <= 1'b0;
    end else if (step_q != CHECK_IDLE) begin
      acc_q <= acc_next;
      multiplier_q <= {multiplier_q[BW_W-2:0], 1'b0};
      if (last_bit) begin
        acc_q <= '0;
        case (step_q)
          CHECK_SPC: begin
            multiplicand_q <= TCOH_PRODUCT_W'(acc_next);
            multiplier_q   <= tcoh;
          end
          CHECK_TCOH: begin
            multiplicand_q <= TCOH_PRODUCT_W'(acc_next[TCOH_SAMPLES_W-1:0]);
            multiplier_q <= pll_bw;
            tcoh_samples <= acc_next[TCOH_SAMPLES_W-1:0];
            tcoh_bad <= (tcoh == '0) || (acc_next > PRODUCT_W'(MAX_TCOH_SAMPLES));
          end
          CHECK_PLL: multiplier_q <= fll_bw;
          CHECK_FLL: multiplier_q <= dll_bw;
          default:   ;
        endcase
        if (step_q inside {CHECK_PLL, CHECK_FLL, CHECK_DLL} && acc_next > PRODUCT_W'(MAX_BW_PRODUCT))
          bandwidth_bad <= 1'b1;
      end
    end
  end

endmodule
