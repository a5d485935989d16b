// Ackee-PDC AXI4-Stream sink with random readiness

module ak_tb_sink #(
  parameter bit ZONE = 1'b1,
  parameter int INDEX = 0
) (
  input  logic        clk,
  input  logic        rst_n,
  input  logic        tvalid,
  output logic        tready,
  input  logic [63:0] tdata,
  input  logic        tlast
);
  import ak_tb_pkg::*;

  int ready_per_million = 1000000;
  longint beats = 0;
  longint lasts = 0;
  longint ready_cycles = 0;
  longint cycles = 0;
  longint last_cycle = 0;

  logic        held;
  logic [63:0] held_data;
  logic        held_last;
  ak_tb_random ready_random;

  initial ready_random = new(ZONE ? $sformatf("zone%0d", INDEX) : "readout");

  // Readiness and the hold rule of a stalled beat
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tready <= 1'b0;
      held <= 1'b0;
    end else begin
      cycles++;
      if (tready) ready_cycles++;
      if (held && (!tvalid || tdata != held_data || tlast != held_last))
        fail($sformatf("%s %0d: stalled beat changed or dropped at cycle %0d", ZONE ? "zone" : "readout",
                       INDEX, now()));
      if (tvalid && tready) begin
        beats++;
        last_cycle = now();
        if (tlast) lasts++;
        if (stream_fd != 0) begin
          if (ZONE) $fwrite(stream_fd, "Z %0d %0d %016x %0d\n", now(), INDEX, tdata, tlast);
          else $fwrite(stream_fd, "R %0d %016x %0d\n", now(), tdata, tlast);
        end
      end
      held <= tvalid && !tready;
      held_data <= tdata;
      held_last <= tlast;
      tready <= ready_random.chance(ready_per_million);
    end
  end

endmodule
