// Store bank arbiter
module ak_sto_arb (
    ak_clk,
    ak_rst_n,
    ak_cfg_starve,
    ak_req,
    ak_gnt
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ak_pdc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PORTS = 4;
  localparam integer REQS = PORTS + 1;
  localparam integer SCRUB = PORTS;
  localparam integer STARVE_W = 8;
  localparam [STARVE_W-1:0] REFUSED_MAX = {STARVE_W{1'b1}};

  input wire ak_clk;
  input wire ak_rst_n;
  input wire [STARVE_W-1:0] ak_cfg_starve;
  input wire [REQS-1:0] ak_req;
  output wire [REQS-1:0] ak_gnt;

  reg [PORTS*STARVE_W-1:0] refused_q;
  reg [PORTS-1:0] starved_q;

  // Set in older_q[i*PORTS+j] when port i has been refused for longer than port j
  reg [PORTS*PORTS-1:0] older_q;

  wire [PORTS-1:0] port_req = ak_req[PORTS-1:0];
  wire [PORTS-1:0] starved_req = port_req & starved_q;
  wire [PORTS-1:0] port_gnt;
  wire [PORTS-1:0] refuse = port_req & ~port_gnt;
  reg [PORTS-1:0] starved_pick;
  integer i;
  integer j;

  // Longest refused among the starved ports
  always @(*) begin
    for (i = 0; i < PORTS; i = i + 1) begin
      starved_pick[i] = starved_req[i];
      for (j = 0; j < PORTS; j = j + 1) begin
        if (j != i && starved_req[j] && !older_q[i*PORTS+j]) starved_pick[i] = 1'b0;
      end
    end
  end

  // Otherwise fixed priority
  assign port_gnt = (starved_req != {PORTS{1'b0}}) ? starved_pick :
      (port_req & (~port_req + {{(PORTS - 1) {1'b0}}, 1'b1}));

  // Scrubber only on idle cycles
  assign ak_gnt = {ak_req[SCRUB] && (port_req == {PORTS{1'b0}}), port_gnt};

  // Order ports by the start of their refusals, ties by priority
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      for (i = 0; i < PORTS; i = i + 1) begin
        for (j = 0; j < PORTS; j = j + 1) older_q[i*PORTS+j] <= (i <= j) ? 1'b1 : 1'b0;
      end
    end else begin
      for (i = 0; i < PORTS; i = i + 1) begin
        for (j = 0; j < PORTS; j = j + 1) begin
          if (refuse[i] != refuse[j]) older_q[i*PORTS+j] <= refuse[i];
          else if (!refuse[i]) older_q[i*PORTS+j] <= (i <= j) ? 1'b1 : 1'b0;
        end
      end
    end
  end

  // Count refusals in a row
  genvar p;
  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_port
      wire [STARVE_W-1:0] refused = refused_q[p*STARVE_W+:STARVE_W];
      wire [STARVE_W-1:0] refused_next = !refuse[p] ? {STARVE_W{1'b0}} :
          (refused == REFUSED_MAX) ? REFUSED_MAX : refused + 1'b1;

      always @(posedge ak_clk or negedge ak_rst_n) begin
        if (!ak_rst_n) begin
          refused_q[p*STARVE_W+:STARVE_W] <= {STARVE_W{1'b0}};
          starved_q[p] <= 1'b0;
        end else begin
          refused_q[p*STARVE_W+:STARVE_W] <= refused_next;
          starved_q[p] <= refuse[p] && (refused_next >= ak_cfg_starve);
        end
      end
    end
  endgenerate

endmodule
