module lbn_scrub_chk
  import lbn_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       dp_mnt_scrub_valid,
    input logic       mnt_dp_scrub_ready,
    input line_addr_t dp_mnt_scrub_addr,
    input logic       dp_ing_scrub_valid,
    input logic       ing_dp_scrub_ready,
    input line_addr_t dp_ing_scrub_addr,
    input logic       crg_dp_scrub_load,
    input line_addr_t crg_dp_scrub_addr,
    input line_addr_t dp_crg_scrub_next
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n); control_known_a :
  assert property (!$isunknown(
      {dp_mnt_scrub_valid, mnt_dp_scrub_ready, dp_ing_scrub_valid, ing_dp_scrub_ready}
  ));

  // requests hold until taken
  patrol_stable_a :
  assert property (dp_mnt_scrub_valid && !mnt_dp_scrub_ready |=> dp_mnt_scrub_valid && $stable(
      dp_mnt_scrub_addr
  ));

  // the next address is the loaded one, or one past it when a request took it
  load_next_a :
  assert property (crg_dp_scrub_load |=> dp_crg_scrub_next == $past(
      crg_dp_scrub_addr
  ) || dp_crg_scrub_next == $past(
      crg_dp_scrub_addr
  ) + 1'b1);

  cov_scrub_fix :
  cover property (dp_ing_scrub_valid && ing_dp_scrub_ready);

  correction_stable_a :
  assert property (dp_ing_scrub_valid && !ing_dp_scrub_ready |=> dp_ing_scrub_valid && $stable(
      dp_ing_scrub_addr
  ));

endmodule

bind lbn_scrub lbn_scrub_chk scrub_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .dp_mnt_scrub_valid(dp_mnt_scrub_valid),
    .mnt_dp_scrub_ready(mnt_dp_scrub_ready),
    .dp_mnt_scrub_addr (dp_mnt_scrub_addr),
    .dp_ing_scrub_valid(dp_ing_scrub_valid),
    .ing_dp_scrub_ready(ing_dp_scrub_ready),
    .dp_ing_scrub_addr (dp_ing_scrub_addr),
    .crg_dp_scrub_load (crg_dp_scrub_load),
    .crg_dp_scrub_addr (crg_dp_scrub_addr),
    .dp_crg_scrub_next (dp_crg_scrub_next)
);
