module lbn_wbuf_chk
  import lbn_pkg::*;
#(
    parameter bit ECC_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic ing_dp_wr_valid,
    input logic dp_ing_wr_ready,
    input logic merge_write_reserve,
    input logic merge_write_valid,
    input logic drain_read_valid,
    input logic output_read_valid,
    input logic mask_first_read_valid,
    input logic mask_output_read_valid
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n); ready_in_reset_a :
  assert property (disable iff (1'b0) !rst_n ##1 !rst_n |-> !dp_ing_wr_ready);

  control_known_a :
  assert property (!$isunknown(
      {
        ing_dp_wr_valid,
        dp_ing_wr_ready,
        merge_write_valid,
        drain_read_valid,
        output_read_valid,
        mask_first_read_valid,
        mask_output_read_valid
      }
  ));

  // the rmw merge owns the write port in its cycle
  merge_first_a :
  assert property (merge_write_valid |-> merge_write_reserve && !dp_ing_wr_ready);

  if (!ECC_EN) begin : g_no_ecc
    no_merge_a :
    assert property (!merge_write_valid);
  end

  // one user per read port
  data_read_port_a :
  assert property (!(drain_read_valid && output_read_valid));

  mask_read_port_a :
  assert property (!(mask_first_read_valid && mask_output_read_valid));

endmodule

bind lbn_wbuf lbn_wbuf_chk #(
    .ECC_EN(ECC_EN)
) wbuf_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .ing_dp_wr_valid       (ing_dp_wr_valid),
    .dp_ing_wr_ready       (dp_ing_wr_ready),
    .merge_write_reserve   (merge_write_reserve),
    .merge_write_valid     (merge_write_valid),
    .drain_read_valid      (drain_read_valid),
    .output_read_valid     (output_read_valid),
    .mask_first_read_valid (mask_first_read_valid),
    .mask_output_read_valid(mask_output_read_valid)
);
