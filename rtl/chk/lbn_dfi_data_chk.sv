module lbn_dfi_data_chk
  import lbn_pkg::*;
#(
    parameter bit ECC_EN = 1'b1
) (
    input logic            clk,
    input logic            rst_n,
    input logic      [4:0] dfi_t_wrdata,
    input logic      [4:0] dfi_t_rddata_en,
    input logic            bke_dp_wr_start_valid,
    input logic            bke_dp_wr_start_zero,
    input logic            bke_dp_rd_start_valid,
    input logic            drain_in_ready,
    input logic            drain_head_valid,
    input logic            beat0_read,
    input logic            dfi_wrdata_en,
    input bmask_t          dfi_wrdata_mask,
    input ecc_beat_t       dfi_wrdata_ecc,
    input logic            dfi_rddata_en
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // known values
  control_known_a :
  assert property (!$isunknown(
      {bke_dp_wr_start_valid, bke_dp_rd_start_valid, dfi_wrdata_en, dfi_rddata_en}
  ));

  // one line on the column bus per two cycles
  one_start_a :
  assert property (!(bke_dp_wr_start_valid && bke_dp_rd_start_valid));

  start_spacing_a :
  assert property (bke_dp_wr_start_valid || bke_dp_rd_start_valid
                   |=> !bke_dp_wr_start_valid && !bke_dp_rd_start_valid);

  // supported latencies
  write_offset_a :
  assert property (bke_dp_wr_start_valid |-> dfi_t_wrdata >= 5'd3 && dfi_t_wrdata <= 5'd17);

  read_offset_a :
  assert property (bke_dp_rd_start_valid |-> dfi_t_rddata_en >= 5'd1);

  // started-line fifo
  drain_no_overflow_a :
  assert property (bke_dp_wr_start_valid |-> drain_in_ready);

  drain_no_underflow_a :
  assert property (beat0_read |-> drain_head_valid);

  // write beats come in pairs
  write_pair_a :
  assert property ($rose(dfi_wrdata_en) |=> dfi_wrdata_en);

  lanes_by_build_a :
  assert property (dfi_wrdata_en |-> (ECC_EN ? dfi_wrdata_mask == '0 : dfi_wrdata_ecc == '0));

  if (!ECC_EN) begin : g_no_ecc
    no_fill_a :
    assert property (!(bke_dp_wr_start_valid && bke_dp_wr_start_zero));
  end

endmodule

bind lbn_dfi_data lbn_dfi_data_chk #(
    .ECC_EN(ECC_EN)
) dfi_data_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .dfi_t_wrdata         (dfi_t_wrdata),
    .dfi_t_rddata_en      (dfi_t_rddata_en),
    .bke_dp_wr_start_valid(bke_dp_wr_start_valid),
    .bke_dp_wr_start_zero (bke_dp_wr_start_zero),
    .bke_dp_rd_start_valid(bke_dp_rd_start_valid),
    .drain_in_ready       (drain_in_ready),
    .drain_head_valid     (drain_head_valid),
    .beat0_read           (beat0_read),
    .dfi_wrdata_en        (dfi_wrdata_en),
    .dfi_wrdata_mask      (dfi_wrdata_mask),
    .dfi_wrdata_ecc       (dfi_wrdata_ecc),
    .dfi_rddata_en        (dfi_rddata_en)
);
