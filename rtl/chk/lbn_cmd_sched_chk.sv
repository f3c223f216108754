module lbn_cmd_sched_chk
  import lbn_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input row_cmd_t                 dfi_row_cmd_p0,
    input row_cmd_t                 dfi_row_cmd_p1,
    input col_cmd_t                 dfi_col_cmd_p0,
    input col_cmd_t                 dfi_col_cmd_p1,
    input logic                     mnt_bke_cmd_valid,
    input logic                     bke_mnt_cmd_ready,
    input mnt_cmd_t                 mnt_bke_cmd,
    input logic                     cmd_go,
    input logic                     maint_go,
    input logic                     maint_slot,
    input logic                     maint_exclusive,
    input logic                     act_go,
    input logic                     act_slot,
    input logic     [NUM_BANKS-1:0] act_grant,
    input logic                     pre_go,
    input logic                     pre_slot,
    input logic     [NUM_BANKS-1:0] pre_grant,
    input logic     [NUM_BANKS-1:0] ref_grant,
    input logic                     line_valid,
    input logic                     line_slot,
    input logic     [NUM_BANKS-1:0] line_grant,
    input logic     [          1:0] col_left_q
);

  logic maint_used;
  logic [1:0] row_used;
  logic [1:0] col_used;

  assign maint_used = cmd_go || maint_go;
  assign row_used[0] = (maint_used && !maint_slot) || (act_go && !act_slot)
      || (pre_go && !pre_slot);
  assign row_used[1] = (maint_used && maint_slot) || (act_go && act_slot) || (pre_go && pre_slot);
  assign col_used[0] = col_left_q != 2'd0 || (line_valid && !line_slot);
  assign col_used[1] = col_left_q >= 2'd2 || line_valid;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // known values
  dfi_known_a :
  assert property (!$isunknown({dfi_row_cmd_p0, dfi_row_cmd_p1, dfi_col_cmd_p0, dfi_col_cmd_p1}));

  // at most one ACT per cycle
  one_act_dfi_a :
  assert property (!(dfi_row_cmd_p0.op == ROW_ACT && dfi_row_cmd_p1.op == ROW_ACT));

  one_act_grant_a :
  assert property ($onehot0(act_grant));

  // no two row commands in one slot, maintenance first
  maint_excludes_act_a :
  assert property (maint_used |-> !act_go);

  act_pre_slots_a :
  assert property (act_go && pre_go |-> act_slot != pre_slot);

  maint_pre_slots_a :
  assert property (maint_used && pre_go |-> maint_slot != pre_slot && !maint_exclusive && !cmd_go);

  one_pre_a :
  assert property ($onehot0(pre_grant) && $onehot0(ref_grant));

  // no two column commands in one slot
  line_start_slot_a :
  assert property (line_valid |-> (line_slot ? col_left_q <= 2'd1 : col_left_q == 2'd0));

  one_line_a :
  assert property ($onehot0(line_grant));

  // dfi slots carry NOP when nothing is issued
  row_nop_p0_a :
  assert property (!row_used[0] |=> dfi_row_cmd_p0 == '0);

  row_nop_p1_a :
  assert property (!row_used[1] |=> dfi_row_cmd_p1 == '0);

  col_nop_p0_a :
  assert property (!col_used[0] |=> dfi_col_cmd_p0 == '0);

  col_nop_p1_a :
  assert property (!col_used[1] |=> dfi_col_cmd_p1 == '0);

  row_used_p0_a :
  assert property (row_used[0] |=> dfi_row_cmd_p0.op != ROW_NOP);

  col_used_p0_a :
  assert property (col_used[0] |=> dfi_col_cmd_p0.op != COL_NOP);

  // maintenance command port
  cmd_ready_valid_a :
  assert property (bke_mnt_cmd_ready |-> mnt_bke_cmd_valid);

  cmd_stable_a :
  assert property (mnt_bke_cmd_valid && !bke_mnt_cmd_ready |=> mnt_bke_cmd_valid && $stable(
      mnt_bke_cmd
  ));

  cmd_on_bus_a :
  assert property (bke_mnt_cmd_ready |=> dfi_row_cmd_p0.op == $past(
      mnt_bke_cmd.op
  ) || dfi_row_cmd_p1.op == $past(
      mnt_bke_cmd.op
  ));

endmodule

bind lbn_cmd_sched lbn_cmd_sched_chk cmd_sched_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .dfi_row_cmd_p0   (dfi_row_cmd_p0),
    .dfi_row_cmd_p1   (dfi_row_cmd_p1),
    .dfi_col_cmd_p0   (dfi_col_cmd_p0),
    .dfi_col_cmd_p1   (dfi_col_cmd_p1),
    .mnt_bke_cmd_valid(mnt_bke_cmd_valid),
    .bke_mnt_cmd_ready(bke_mnt_cmd_ready),
    .mnt_bke_cmd      (mnt_bke_cmd),
    .cmd_go           (cmd_go),
    .maint_go         (maint_go),
    .maint_slot       (maint_slot),
    .maint_exclusive  (maint_exclusive),
    .act_go           (act_go),
    .act_slot         (act_slot),
    .act_grant        (act_grant),
    .pre_go           (pre_go),
    .pre_slot         (pre_slot),
    .pre_grant        (pre_grant),
    .ref_grant        (ref_grant),
    .line_valid       (line_valid),
    .line_slot        (line_slot),
    .line_grant       (line_grant),
    .col_left_q       (col_left_q)
);
