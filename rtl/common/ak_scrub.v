// Memory scrub engine
module ak_scrub (
    ak_clk,
    ak_rst_n,
    ak_enable,
    ak_interval,
    ak_scrub_req,
    ak_scrub_we,
    ak_scrub_addr,
    ak_scrub_wdata,
    ak_scrub_gnt,
    ak_scrub_rvalid,
    ak_scrub_rdata,
    ak_scrub_corr,
    ak_scrub_unc,
    ak_mem_wr,
    ak_mem_wr_addr,
    ak_scrub_corr_evt,
    ak_scrub_unc_evt,
    ak_scrub_evt_addr
);

  parameter integer DEPTH = 4096;
  parameter integer ADDR_W = 12;
  parameter integer DATA_W = 64;

  localparam [1:0] ST_WAIT = 2'd0;
  localparam [1:0] ST_READ = 2'd1;
  localparam [1:0] ST_RETURN = 2'd2;
  localparam [1:0] ST_WRITE = 2'd3;
  localparam integer LAST_ADDR = DEPTH - 1;

  input wire ak_clk;
  input wire ak_rst_n;
  input wire ak_enable;
  input wire [15:0] ak_interval;
  output wire ak_scrub_req;
  output wire ak_scrub_we;
  output wire [ADDR_W-1:0] ak_scrub_addr;
  output wire [DATA_W-1:0] ak_scrub_wdata;
  input wire ak_scrub_gnt;
  input wire ak_scrub_rvalid;
  input wire [DATA_W-1:0] ak_scrub_rdata;
  input wire ak_scrub_corr;
  input wire ak_scrub_unc;
  input wire ak_mem_wr;
  input wire [ADDR_W-1:0] ak_mem_wr_addr;
  output reg ak_scrub_corr_evt;
  output reg ak_scrub_unc_evt;
  output reg [ADDR_W-1:0] ak_scrub_evt_addr;

  reg [1:0] state_q;
  reg [15:0] wait_q;
  reg [ADDR_W-1:0] addr_q;
  reg [DATA_W-1:0] data_q;
  reg stale_q;

  wire wait_done = ({1'b0, wait_q} + 17'd1 >= {1'b0, ak_interval});
  wire hit_write = ak_mem_wr && (ak_mem_wr_addr == addr_q);
  wire [ADDR_W-1:0] addr_next = (addr_q == LAST_ADDR[ADDR_W-1:0]) ? {ADDR_W{1'b0}} : addr_q + 1'b1;

  assign ak_scrub_req = (state_q == ST_READ) || ((state_q == ST_WRITE) && !hit_write);
  assign ak_scrub_we = (state_q == ST_WRITE);
  assign ak_scrub_addr = addr_q;
  assign ak_scrub_wdata = data_q;

  // Step through read, return and write-back
  always @(posedge ak_clk or negedge ak_rst_n) begin
    if (!ak_rst_n) begin
      state_q <= ST_WAIT;
      wait_q <= 16'd0;
      addr_q <= {ADDR_W{1'b0}};
      data_q <= {DATA_W{1'b0}};
      stale_q <= 1'b0;
      ak_scrub_corr_evt <= 1'b0;
      ak_scrub_unc_evt <= 1'b0;
      ak_scrub_evt_addr <= {ADDR_W{1'b0}};
    end else begin
      ak_scrub_corr_evt <= 1'b0;
      ak_scrub_unc_evt  <= 1'b0;

      // Count cycles since the last read grant
      if ((state_q == ST_READ) && ak_scrub_gnt) begin
        wait_q <= 16'd1;
      end else if (wait_q != 16'hFFFF) begin
        wait_q <= wait_q + 16'd1;
      end

      case (state_q)
        ST_WAIT: begin
          if (ak_enable && wait_done) begin
            state_q <= ST_READ;
          end
        end

        ST_READ: begin
          if (ak_scrub_gnt) begin
            state_q <= ST_RETURN;
            stale_q <= 1'b0;
          end
        end

        ST_RETURN: begin
          if (hit_write) begin
            stale_q <= 1'b1;
          end
          if (ak_scrub_rvalid) begin
            ak_scrub_corr_evt <= ak_scrub_corr;
            ak_scrub_unc_evt <= ak_scrub_unc;
            ak_scrub_evt_addr <= addr_q;
            data_q <= ak_scrub_rdata;
            if (ak_scrub_corr && !ak_scrub_unc && !stale_q && !hit_write) begin
              state_q <= ST_WRITE;
            end else begin
              state_q <= ST_WAIT;
              addr_q  <= addr_next;
            end
          end
        end

        default: begin
          // Drop the write-back when the word was rewritten since the read
          if (hit_write || ak_scrub_gnt) begin
            state_q <= ST_WAIT;
            addr_q  <= addr_next;
          end
        end
      endcase
    end
  end

endmodule
