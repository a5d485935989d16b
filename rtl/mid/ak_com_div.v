// Pipelined restoring divider
module ak_com_div (
    ak_clk,
    ak_enable,
    ak_numerator,
    ak_denominator,
    ak_quotient
);

  parameter integer NUMERATOR_W = 13;
  parameter integer DENOMINATOR_W = 7;
  parameter integer QUOTIENT_W = 7;
  parameter integer STEPS_PER_STAGE = 2;

  // The numerator must be below the denominator times 2^QUOTIENT_W, so that
  // the quotient fits. Latency is one cycle per STEPS_PER_STAGE steps.
  localparam integer SHIFTED_W = DENOMINATOR_W + QUOTIENT_W - 1;
  localparam integer TRIAL_W = (NUMERATOR_W > SHIFTED_W ? NUMERATOR_W : SHIFTED_W) + 1;

  input wire ak_clk;
  input wire ak_enable;
  input wire [NUMERATOR_W-1:0] ak_numerator;
  input wire [DENOMINATOR_W-1:0] ak_denominator;
  output wire [QUOTIENT_W-1:0] ak_quotient;

  genvar step;
  generate
    for (step = 0; step < QUOTIENT_W; step = step + 1) begin : g_step
      localparam integer SHIFT = QUOTIENT_W - 1 - step;
      localparam integer REGISTERED = ((step + 1) % STEPS_PER_STAGE == 0 || step == QUOTIENT_W - 1) ? 1 : 0;

      wire [NUMERATOR_W-1:0] remainder_in;
      wire [DENOMINATOR_W-1:0] denominator_in;
      wire [QUOTIENT_W-1:0] quotient_in;
      wire [QUOTIENT_W-1:0] quotient_out;

      // The last step leaves these unused
      /* verilator lint_off UNUSEDSIGNAL */
      wire [NUMERATOR_W-1:0] remainder_out;
      wire [DENOMINATOR_W-1:0] denominator_out;
      /* verilator lint_on UNUSEDSIGNAL */

      // Take the inputs of this step
      if (step == 0) begin : g_first
        assign remainder_in = ak_numerator;
        assign denominator_in = ak_denominator;
        assign quotient_in = {QUOTIENT_W{1'b0}};
      end else begin : g_next
        assign remainder_in = g_step[step-1].remainder_out;
        assign denominator_in = g_step[step-1].denominator_out;
        assign quotient_in = g_step[step-1].quotient_out;
      end

      // Subtract the shifted denominator where it fits
      wire [TRIAL_W-1:0] shifted = {{(TRIAL_W - DENOMINATOR_W) {1'b0}}, denominator_in} << SHIFT;
      wire [TRIAL_W-1:0] trial = {{(TRIAL_W - NUMERATOR_W) {1'b0}}, remainder_in} - shifted;
      wire fits = !trial[TRIAL_W-1];
      wire [NUMERATOR_W-1:0] remainder_next = fits ? trial[NUMERATOR_W-1:0] : remainder_in;
      wire [QUOTIENT_W-1:0] quotient_next = quotient_in | ({{(QUOTIENT_W - 1) {1'b0}}, fits} << SHIFT);

      if (REGISTERED != 0) begin : g_register
        reg [NUMERATOR_W-1:0] remainder_q;
        reg [DENOMINATOR_W-1:0] denominator_q;
        reg [QUOTIENT_W-1:0] quotient_q;

        always @(posedge ak_clk) begin
          if (ak_enable) begin
            remainder_q <= remainder_next;
            denominator_q <= denominator_in;
            quotient_q <= quotient_next;
          end
        end

        assign remainder_out = remainder_q;
        assign denominator_out = denominator_q;
        assign quotient_out = quotient_q;
      end else begin : g_pass
        assign remainder_out = remainder_next;
        assign denominator_out = denominator_in;
        assign quotient_out = quotient_next;
      end
    end
  endgenerate

  assign ak_quotient = g_step[QUOTIENT_W-1].quotient_out;

endmodule
