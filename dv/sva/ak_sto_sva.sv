// Event store checker
module ak_sto_sva #(
    parameter integer ADDR_W = 12
) (
    input logic ak_clk,
    input logic ak_rst_n,
    input logic [7:0] ak_cfg_starve,
    input logic [3:0] ak_zrd_req,
    input logic [3:0] ak_zrd_we,
    input logic [4*ADDR_W-1:0] ak_zrd_addr,
    input logic [3:0] ak_zrd_gnt,
    input logic [3:0] ak_zrd_rvalid,
    input logic [3:0] ak_wrq_req,
    input logic [3:0] ak_wrq_we,
    input logic [4*ADDR_W-1:0] ak_wrq_addr,
    input logic [4*64-1:0] ak_wrq_wdata,
    input logic [3:0] ak_wrq_gnt,
    input logic [3:0] ak_wrq_rvalid,
    input logic [3:0] ak_fl_req,
    input logic [3:0] ak_fl_we,
    input logic [4*ADDR_W-1:0] ak_fl_addr,
    input logic [4*64-1:0] ak_fl_wdata,
    input logic [3:0] ak_fl_gnt,
    input logic [3:0] ak_fl_rvalid,
    input logic [3:0] ak_l1_req,
    input logic [3:0] ak_l1_we,
    input logic [4*ADDR_W-1:0] ak_l1_addr,
    input logic [3:0] ak_l1_gnt,
    input logic [3:0] ak_l1_rvalid,
    input logic [3:0] ram_en,
    input logic [3:0] ram_we,
    input logic [4*ADDR_W-1:0] ram_addr,
    input logic [3:0] pend,
    input logic [3:0] scrub_evt
);

  for (genvar b = 0; b < 4; b++) begin : g_bank
    wire [3:0] req = {ak_l1_req[b], ak_fl_req[b], ak_wrq_req[b], ak_zrd_req[b]};
    wire [3:0] we = {ak_l1_we[b], ak_fl_we[b], ak_wrq_we[b], ak_zrd_we[b]};
    wire [3:0] gnt = {ak_l1_gnt[b], ak_fl_gnt[b], ak_wrq_gnt[b], ak_zrd_gnt[b]};
    wire [3:0] rvalid = {ak_l1_rvalid[b], ak_fl_rvalid[b], ak_wrq_rvalid[b], ak_zrd_rvalid[b]};

    // One grant per bank, only to a requester
    a_one_grant :
    assert property (@(posedge ak_clk) disable iff (!ak_rst_n) $onehot0(gnt))
    else $error("ak_sto: bank %0d granted %b", b, gnt);

    a_grant_requested :
    assert property (@(posedge ak_clk) disable iff (!ak_rst_n) (gnt & ~req) == 4'b0)
    else $error("ak_sto: bank %0d grant %b without request %b", b, gnt, req);

    // Scrubber only in idle cycles
    a_scrub_idle :
    assert property (@(posedge ak_clk) disable iff (!ak_rst_n) (req != 4'b0) |-> (gnt != 4'b0))
    else $error("ak_sto: bank %0d idle with requests %b", b, req);

    a_ram_granted :
    assert property (@(posedge ak_clk) disable iff (!ak_rst_n) (gnt != 4'b0) |-> ram_en[b])
    else $error("ak_sto: bank %0d grant without access", b);

    // Read data exactly three cycles after the grant
    logic [3:0] read_d1;
    logic [3:0] read_d2;
    logic [3:0] read_d3;

    always_ff @(posedge ak_clk or negedge ak_rst_n) begin
      if (!ak_rst_n) begin
        read_d1 <= 4'b0;
        read_d2 <= 4'b0;
        read_d3 <= 4'b0;
      end else begin
        read_d1 <= gnt & ~we;
        read_d2 <= read_d1;
        read_d3 <= read_d2;
      end
    end

    a_latency :
    assert property (@(posedge ak_clk) disable iff (!ak_rst_n) rvalid == read_d3)
    else
      $error("ak_sto: bank %0d returns %b, reads granted 3 cycles before %b", b, rvalid, read_d3);

    // Requests hold until granted
    a_zrd_hold :
    assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
        ak_zrd_req[b] && !ak_zrd_gnt[b] |=> ak_zrd_req[b] && $stable(
        ak_zrd_we[b]
    ) && $stable(
        ak_zrd_addr[b*ADDR_W+:ADDR_W]
    ))
    else $error("ak_sto: zrd request on bank %0d dropped or changed", b);

    a_wrq_hold :
    assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
        ak_wrq_req[b] && !ak_wrq_gnt[b] |=> ak_wrq_req[b] && $stable(
        ak_wrq_we[b]
    ) && $stable(
        ak_wrq_addr[b*ADDR_W+:ADDR_W]
    ) && $stable(
        ak_wrq_wdata[b*64+:64]
    ))
    else $error("ak_sto: wrq request on bank %0d dropped or changed", b);

    a_fl_hold :
    assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
        ak_fl_req[b] && !ak_fl_gnt[b] |=> ak_fl_req[b] && $stable(
        ak_fl_we[b]
    ) && $stable(
        ak_fl_addr[b*ADDR_W+:ADDR_W]
    ) && $stable(
        ak_fl_wdata[b*64+:64]
    ))
    else $error("ak_sto: fl request on bank %0d dropped or changed", b);

    a_l1_hold :
    assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
        ak_l1_req[b] && !ak_l1_gnt[b] |=> ak_l1_req[b] && $stable(
        ak_l1_we[b]
    ) && $stable(
        ak_l1_addr[b*ADDR_W+:ADDR_W]
    ))
    else $error("ak_sto: l1 request on bank %0d dropped or changed", b);

    // Count refusals in a row and note the place of each request when it is starved. A request is
    // bounded by the largest STARVE_LIMIT held from its first cycle on, so a write of the limit during
    // its wait can lengthen it to the old limit but never beyond the larger of the two.
    int unsigned refused[4];
    int unsigned limit_q[4];
    int unsigned limit[4];
    int unsigned place_q[4];
    int unsigned place[4];
    logic [3:0] ahead[4];
    logic [3:0] starved;

    always_comb begin
      for (int p = 0; p < 4; p++) begin
        limit[p] = refused[p] != 0 && limit_q[p] > ak_cfg_starve ? limit_q[p] : ak_cfg_starve;
        starved[p] = req[p] && refused[p] >= limit[p];
        place[p] = 1;
        for (int q = 0; q < 4; q++) begin
          ahead[p][q] = q != p && req[q] && (refused[q] > refused[p] || (refused[q] == refused[p] && q < p));
          place[p] += ahead[p][q];
        end
        if (refused[p] != limit[p]) place[p] = place_q[p];
      end
    end

    always_ff @(posedge ak_clk or negedge ak_rst_n) begin
      if (!ak_rst_n) begin
        for (int p = 0; p < 4; p++) begin
          refused[p] <= 0;
          limit_q[p] <= 0;
          place_q[p] <= 0;
        end
      end else begin
        for (int p = 0; p < 4; p++) begin
          refused[p] <= (req[p] && !gnt[p]) ? refused[p] + 1 : 0;
          limit_q[p] <= limit[p];
          if (starved[p]) place_q[p] <= place[p];
        end
      end
    end

    // Starved requests go in the order their refusals began, ties in priority order, one per cycle
    a_starved_three :
    assert property (@(posedge ak_clk) disable iff (!ak_rst_n) $countones(starved) <= 3)
    else $error("ak_sto: bank %0d has requests %b starved at once", b, starved);

    for (genvar p = 0; p < 4; p++) begin : g_port
      a_starved_order :
      assert property (@(posedge ak_clk) disable iff (!ak_rst_n) starved[p] && gnt[p] |-> ahead[p] == 4'b0)
      else $error("ak_sto: bank %0d grants starved port %0d ahead of ports %b", b, p, ahead[p]);

      a_starved_bound :
      assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
          starved[p] && refused[p] + 1 >= limit[p] + place[p] |-> gnt[p])
      else
        $error(
            "ak_sto: bank %0d port %0d refused %0d cycles, starved in place %0d, limit %0d",
            b,
            p,
            refused[p] + 1,
            place[p],
            limit[p]
        );

      a_wait_bound :
      assert property (@(posedge ak_clk) disable iff (!ak_rst_n) req[p] && refused[p] >= limit[p] + 2 |-> gnt[p])
      else $error("ak_sto: bank %0d port %0d refused beyond its limit + 2 cycles", b, p);
    end

    // A scrub write-back follows its own read with no port write to the word in between
    wire port_access = gnt != 4'b0;
    wire scrub_read = ram_en[b] && !ram_we[b] && !port_access;
    wire scrub_write = ram_en[b] && ram_we[b] && !port_access;
    wire [ADDR_W-1:0] bank_addr = ram_addr[b*ADDR_W+:ADDR_W];
    logic [ADDR_W-1:0] scrub_addr_q;
    logic scrub_read_q;
    logic overwritten_q;

    always_ff @(posedge ak_clk or negedge ak_rst_n) begin
      if (!ak_rst_n) begin
        scrub_addr_q <= '0;
        scrub_read_q <= 1'b0;
        overwritten_q <= 1'b0;
      end else if (scrub_read) begin
        scrub_addr_q <= bank_addr;
        scrub_read_q <= 1'b1;
        overwritten_q <= 1'b0;
      end else if (scrub_write) begin
        scrub_read_q <= 1'b0;
      end else if (port_access && ram_we[b] && bank_addr == scrub_addr_q) begin
        overwritten_q <= 1'b1;
      end
    end

    a_scrub_write_back :
    assert property (@(posedge ak_clk) disable iff (!ak_rst_n)
        scrub_write |-> scrub_read_q && bank_addr == scrub_addr_q && !overwritten_q)
    else $error("ak_sto: bank %0d scrub write-back of word %0d over a later port write", b, bank_addr);

    // A scrub result never finds its bank's log slot taken
    a_log_slot :
    assert property (@(posedge ak_clk) disable iff (!ak_rst_n) scrub_evt[b] |-> !pend[b] ||
        ((pend & (~pend + 4'd1)) == (4'b1 << b)))
    else $error("ak_sto: scrub result of bank %0d overwrote a pending one", b);
  end

endmodule

bind ak_sto ak_sto_sva #(
    .ADDR_W(ADDR_W)
) u_ak_sto_sva (
    .ak_clk(ak_clk),
    .ak_rst_n(ak_rst_n),
    .ak_cfg_starve(ak_cfg_starve),
    .ak_zrd_req(ak_zrd_req),
    .ak_zrd_we(ak_zrd_we),
    .ak_zrd_addr(ak_zrd_addr),
    .ak_zrd_gnt(ak_zrd_gnt),
    .ak_zrd_rvalid(ak_zrd_rvalid),
    .ak_wrq_req(ak_wrq_req),
    .ak_wrq_we(ak_wrq_we),
    .ak_wrq_addr(ak_wrq_addr),
    .ak_wrq_wdata(ak_wrq_wdata),
    .ak_wrq_gnt(ak_wrq_gnt),
    .ak_wrq_rvalid(ak_wrq_rvalid),
    .ak_fl_req(ak_fl_req),
    .ak_fl_we(ak_fl_we),
    .ak_fl_addr(ak_fl_addr),
    .ak_fl_wdata(ak_fl_wdata),
    .ak_fl_gnt(ak_fl_gnt),
    .ak_fl_rvalid(ak_fl_rvalid),
    .ak_l1_req(ak_l1_req),
    .ak_l1_we(ak_l1_we),
    .ak_l1_addr(ak_l1_addr),
    .ak_l1_gnt(ak_l1_gnt),
    .ak_l1_rvalid(ak_l1_rvalid),
    .ram_en({u_bank[3].access, u_bank[2].access, u_bank[1].access, u_bank[0].access}),
    .ram_we({u_bank[3].write, u_bank[2].write, u_bank[1].write, u_bank[0].write}),
    .ram_addr({u_bank[3].addr, u_bank[2].addr, u_bank[1].addr, u_bank[0].addr}),
    .pend(pend_q),
    .scrub_evt(scrub_evt)
);
