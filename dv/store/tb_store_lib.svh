// Store testbench helpers

// SECDED rows and column lookup, from the H matrix of the specification
logic [63:0] tb_row[8];
int tb_column[256];

initial begin
  for (int s = 0; s < 256; s++) tb_column[s] = -1;
  for (int i = 0; i < 64; i++) begin
    for (int j = 0; j < 8; j++) tb_row[j][i] = AK_SECDED_H_COLS[8*i+j];
    tb_column[AK_SECDED_H_COLS[8*i+:8]] = i;
  end
end

function automatic logic [71:0] tb_encode(input logic [63:0] data);
  logic [7:0] check;
  for (int j = 0; j < 8; j++) check[j] = ^(data & tb_row[j]);
  return {check, data};
endfunction

// Correct one flipped bit, flag two
function automatic void tb_decode(input logic [71:0] code, output logic [63:0] data,
                                  output bit corr, output bit unc);
  logic [ 7:0] syndrome;
  logic [71:0] clean;
  clean = tb_encode(code[63:0]);
  syndrome = code[71:64] ^ clean[71:64];
  data = code[63:0];
  corr = 1'b0;
  unc = 1'b0;
  if (syndrome == 8'h00) return;
  if (tb_column[syndrome] >= 0) begin
    data[tb_column[syndrome]] = ~data[tb_column[syndrome]];
    corr = 1'b1;
  end else if ($countones(syndrome) == 1) begin
    corr = 1'b1;
  end else begin
    unc = 1'b1;
  end
endfunction

// Fail with a reason
task automatic tb_fail(input string reason);
  $display("TEST FAILED: %s", reason);
  $fatal(1, reason);
endtask
