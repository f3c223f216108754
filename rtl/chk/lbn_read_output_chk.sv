module lbn_read_output_chk
  import lbn_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      done_valid,
    input logic      done_in_ready,
    input logic      ing_dp_fwd_valid,
    input logic      dp_ing_fwd_ready,
    input logic      head_valid,
    input logic      head_pop,
    input logic      wbuf_read_valid,
    input logic      wbuf_read_busy,
    input logic      mask_read_valid,
    input logic      mask_read_busy,
    input logic      up_rdata_valid,
    input logic      up_rdata_ready,
    input up_rdata_t up_rdata,
    input logic      stage_plain,
    input logic      dp_ing_tag_free_valid,
    input tag_t      dp_ing_tag_free,
    input logic      dp_ing_unpin_valid
);

  logic beat1_owed_q;
  tag_t beat1_tag_q;
  logic last_taken;
  logic first_taken;

  assign first_taken = up_rdata_valid && up_rdata_ready && !up_rdata.beat;
  assign last_taken  = up_rdata_valid && up_rdata_ready && up_rdata.beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat1_owed_q <= 1'b0;
      beat1_tag_q  <= '0;
    end else if (first_taken) begin
      beat1_owed_q <= 1'b1;
      beat1_tag_q  <= up_rdata.tag;
    end else if (last_taken) begin
      beat1_owed_q <= 1'b0;
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // reset
  fwd_ready_in_reset_a :
  assert property (disable iff (1'b0) !rst_n ##1 !rst_n |-> !dp_ing_fwd_ready && !up_rdata_valid);

  // known values
  control_known_a :
  assert property (!$isunknown(
      {
        done_valid,
        ing_dp_fwd_valid,
        dp_ing_fwd_ready,
        head_valid,
        head_pop,
        wbuf_read_valid,
        mask_read_valid,
        up_rdata_valid,
        up_rdata_ready,
        dp_ing_tag_free_valid,
        dp_ing_unpin_valid
      }
  ));

  rdata_known_a :
  assert property (up_rdata_valid |-> !$isunknown({up_rdata.tag, up_rdata.beat, up_rdata.error}));

  // completion fifo
  done_no_overflow_a :
  assert property (done_valid |-> done_in_ready);

  fwd_no_overflow_a :
  assert property (ing_dp_fwd_valid && dp_ing_fwd_ready |-> done_in_ready && !done_valid);

  done_no_underflow_a :
  assert property (head_pop |-> head_valid);

  // the drain and the rmw merge keep their ports
  wbuf_port_a :
  assert property (wbuf_read_valid |-> !wbuf_read_busy);

  mask_port_a :
  assert property (mask_read_valid |-> !mask_read_busy);

  // output beat stable under a stall
  rdata_stable_a :
  assert property (up_rdata_valid && !up_rdata_ready |=> up_rdata_valid && $stable(up_rdata));

  // beat 1 of the same line follows beat 0, with no other beat between
  beat_order_a :
  assert property (up_rdata_valid |-> (beat1_owed_q ? up_rdata.beat && up_rdata.tag == beat1_tag_q
                                                    : !up_rdata.beat));

  plain_back_to_back_a :
  assert property (first_taken && stage_plain |=> up_rdata_valid);

  // releases follow the last beat
  tag_free_a :
  assert property (dp_ing_tag_free_valid |-> $past(
      last_taken
  ) && dp_ing_tag_free == $past(
      up_rdata.tag
  ));

  unpin_a :
  assert property (dp_ing_unpin_valid |-> dp_ing_tag_free_valid);

  cov_rdata_long_stall :
  cover property (up_rdata_valid && !up_rdata_ready ##1 up_rdata_valid && !up_rdata_ready);

endmodule

bind lbn_read_output lbn_read_output_chk read_output_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .done_valid           (done_valid),
    .done_in_ready        (done_in_ready),
    .ing_dp_fwd_valid     (ing_dp_fwd_valid),
    .dp_ing_fwd_ready     (dp_ing_fwd_ready),
    .head_valid           (head_valid),
    .head_pop             (head_pop),
    .wbuf_read_valid      (wbuf_read_valid),
    .wbuf_read_busy       (wbuf_read_busy),
    .mask_read_valid      (mask_read_valid),
    .mask_read_busy       (mask_read_busy),
    .up_rdata_valid       (up_rdata_valid),
    .up_rdata_ready       (up_rdata_ready),
    .up_rdata             (up_rdata),
    .stage_plain          (!stage_q.done.from_wbuf && !stage_q.done.link_valid),
    .dp_ing_tag_free_valid(dp_ing_tag_free_valid),
    .dp_ing_tag_free      (dp_ing_tag_free),
    .dp_ing_unpin_valid   (dp_ing_unpin_valid)
);
