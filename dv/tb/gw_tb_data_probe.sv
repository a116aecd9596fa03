// Data array error injection

module gw_tb_data_probe (
  input logic clk
);
  import gw_tb_pkg::*;

  int served = 0;

  // Flip two bits of one word in every row that holds the requested beat,
  // on the falling edge so that no write of the macro races the change
  always @(negedge clk)
    if (inject_request != served) begin
      served = inject_request;
      foreach (fakeram7_256x256.mem[row])
        if (fakeram7_256x256.mem[row] === inject_beat) begin
          fakeram7_256x256.mem[row][inject_word*64+INJECT_BIT_A] ^= 1'b1;
          fakeram7_256x256.mem[row][inject_word*64+INJECT_BIT_B] ^= 1'b1;
          inject_rows++;
          $display("tb: injected a double-bit error into word %0d of row %0d in %m", inject_word, row);
        end
    end
endmodule
