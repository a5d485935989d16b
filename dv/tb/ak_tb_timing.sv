// Ackee-PDC timing system model

module ak_tb_timing (
  input  logic       clk,
  input  logic       rst_n,
  output logic       strobe,
  output logic       mark,
  output logic       l1a_valid,
  output logic [9:0] l1a_crossing
);
  import ak_tb_pkg::*;

  int period = 12;
  int mark_every = 0;
  int accept_per_million = 25000;
  int accept_age_min = 10;
  int accept_age_max = 900;
  bit running = 1'b0;

  int crossing = 0;
  int strobes = 0;
  int accepts = 0;
  int countdown = 0;
  bit restart_armed = 1'b0;
  int random_at = -1;
  int random_cid = 0;
  logic [9:0] directed[$];
  ak_tb_random accept_random;

  initial begin
    accept_random = new("timing");
    strobe = 1'b0;
    mark = 1'b0;
    l1a_valid = 1'b0;
    l1a_crossing = '0;
  end

  task automatic accept(int cid);
    directed.push_back(10'(cid));
  endtask

  task automatic arm_restart();
    restart_armed = 1'b1;
  endtask

  // Strobes, marks and accepts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strobe <= 1'b0;
      mark <= 1'b0;
      l1a_valid <= 1'b0;
      l1a_crossing <= '0;
      crossing = 0;
      countdown = 0;
      random_at = -1;
      restart_armed = 1'b0;
    end else begin
      strobe <= 1'b0;
      mark <= 1'b0;
      l1a_valid <= 1'b0;
      if (running) begin
        if (countdown == 0) begin
          bit marked;
          countdown = period - 1;
          strobes++;
          marked = mark_every > 0 && strobes % mark_every == 0;
          strobe <= 1'b1;
          mark <= marked;
          if (restart_armed && marked) begin
            crossing = 0;
            restart_armed = 1'b0;
          end else begin
            crossing = (crossing + 1) % 4096;
          end
          if (accept_random.chance(accept_per_million)) begin
            random_at = accept_random.draw(period);
            random_cid = (crossing - accept_age_min - accept_random.draw(accept_age_max - accept_age_min + 1))
                         & 10'h3FF;
          end
        end else begin
          countdown--;
        end
      end

      // Directed accepts go first, a random one waits a cycle
      if (directed.size() > 0) begin
        l1a_valid <= 1'b1;
        l1a_crossing <= directed.pop_front();
        accepts++;
      end else if (random_at == 0) begin
        l1a_valid <= 1'b1;
        l1a_crossing <= 10'(random_cid);
        accepts++;
        random_at = -1;
      end else if (random_at > 0) begin
        random_at--;
      end
    end
  end

endmodule
