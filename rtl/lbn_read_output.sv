module lbn_read_output
  import lbn_pkg::*;
#(
    localparam int unsigned WordAddressWidth   = WB_IDX_W + 1,
    localparam int unsigned BufferAddressWidth = TAG_W + 1
) (
    input logic clk,
    input logic rst_n,

    // completions from dram reads and forwarded reads
    input  logic     done_valid,
    input  rd_done_t done,
    input  logic     ing_dp_fwd_valid,
    output logic     dp_ing_fwd_ready,
    input  rd_done_t ing_dp_fwd,

    // read buffer
    output logic                           buffer_read_valid,
    output logic  [BufferAddressWidth-1:0] buffer_read_address,
    input  beat_t                          buffer_read_data,

    // copies into the read buffer, after the dram reads
    input  logic                            buffer_write_soon,
    output logic                            copy_write_valid,
    output logic   [BufferAddressWidth-1:0] copy_write_address,
    output beat_t                           copy_write_data,
    output bmask_t                          copy_write_enable,

    // write buffer, after the drain and the rmw merge
    output logic                          wbuf_read_valid,
    output logic   [WordAddressWidth-1:0] wbuf_read_address,
    input  logic                          wbuf_read_busy,
    input  beat_t                         wbuf_read_data,
    output logic                          mask_read_valid,
    output logic   [WordAddressWidth-1:0] mask_read_address,
    input  logic                          mask_read_busy,
    input  bmask_t                        mask_read_data,

    // upstream read data
    output logic      up_rdata_valid,
    input  logic      up_rdata_ready,
    output up_rdata_t up_rdata,

    // releases
    output logic   dp_ing_tag_free_valid,
    output tag_t   dp_ing_tag_free,
    output logic   dp_ing_unpin_valid,
    output wbidx_t dp_ing_unpin_line,
    output logic   output_busy
);

  localparam int unsigned DoneDepth = NUM_TAGS;

  typedef struct packed {
    rd_done_t done;
    logic     beat;
  } output_beat_t;

  // completion fifo, dram completions first
  logic                             push_valid;
  rd_done_t                         push_entry;
  logic                             done_in_ready;
  logic                             head_valid;
  rd_done_t                         head;
  logic                             head_pop;
  logic                             done_empty;
  logic                             next_valid;
  rd_done_t                         next;
  logic     [$clog2(DoneDepth+1):0] done_count;

  assign dp_ing_fwd_ready = done_in_ready && !done_valid;
  assign push_valid = done_valid || ing_dp_fwd_valid;
  assign push_entry = done_valid ? done : ing_dp_fwd;

  lbn_ram_fifo #(
      .WIDTH($bits(rd_done_t)),
      .DEPTH(DoneDepth)
  ) u_done_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (push_valid),
      .in_ready  (done_in_ready),
      .in_data   (push_entry),
      .out_valid (head_valid),
      .out_ready (head_pop),
      .out_data  (head),
      .next_valid(next_valid),
      .next_data (next),
      .empty     (done_empty),
      .count     (done_count)
  );

  // Forwarded and linked lines are first copied into the read buffer under the line's mask, so
  // every beat leaves from the read buffer. Its output holds while a beat is stalled, which the
  // write-buffer outputs do not, because the drain and the rmw merge keep reading them.
  logic need_copy;
  logic need_mask;
  logic copy_beat_q;
  logic copied_q;
  logic copy_issue;

  assign need_copy = head.from_wbuf || head.link_valid;
  assign need_mask = !head.from_wbuf;
  assign copy_issue = head_valid && need_copy && !copied_q && !wbuf_read_busy
      && !(need_mask && mask_read_busy) && !buffer_write_soon;

  assign wbuf_read_valid = copy_issue;
  assign wbuf_read_address = {head.line, copy_beat_q};
  assign mask_read_valid = copy_issue && need_mask;
  assign mask_read_address = {head.line, copy_beat_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_beat_q <= 1'b0;
      copied_q <= 1'b0;
    end else begin
      if (copy_issue) copy_beat_q <= !copy_beat_q;
      if (copy_issue && copy_beat_q) copied_q <= 1'b1;
      else if (head_pop) copied_q <= 1'b0;
    end
  end

  // copy write, one cycle after the read
  logic copy_write_q;
  logic copy_whole_q;
  logic copy_write_beat_q;
  tag_t copy_write_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_write_q <= 1'b0;
    end else begin
      copy_write_q <= copy_issue;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_whole_q <= 1'b0;
      copy_write_beat_q <= 1'b0;
      copy_write_tag_q <= '0;
    end else if (copy_issue) begin
      copy_whole_q <= head.from_wbuf;
      copy_write_beat_q <= copy_beat_q;
      copy_write_tag_q <= head.tag;
    end
  end

  assign copy_write_valid = copy_write_q;
  assign copy_write_address = {copy_write_tag_q, copy_write_beat_q};
  assign copy_write_data = wbuf_read_data;
  assign copy_write_enable = copy_whole_q ? '1 : mask_read_data;

  // read issue: both beats of the head line, beat 0 first
  logic         read_beat_q;
  logic         stage_free;
  logic         issue;
  logic         stage_valid_q;
  output_beat_t stage_q;

  assign stage_free = !stage_valid_q || up_rdata_ready;
  assign issue = head_valid && (!need_copy || copied_q) && !copy_write_q && stage_free;
  assign head_pop = issue && read_beat_q;

  assign buffer_read_valid = issue;
  assign buffer_read_address = {head.tag, read_beat_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_beat_q <= 1'b0;
    end else if (issue) begin
      read_beat_q <= !read_beat_q;
    end
  end

  // output stage on the read-buffer output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
    end else if (stage_free) begin
      stage_valid_q <= issue;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
    end else if (issue) begin
      stage_q <= '{done: head, beat: read_beat_q};
    end
  end

  always_comb begin
    up_rdata       = '0;
    up_rdata.data  = buffer_read_data;
    up_rdata.tag   = stage_q.done.tag;
    up_rdata.beat  = stage_q.beat;
    up_rdata.error = stage_q.done.error;
  end

  assign up_rdata_valid = stage_valid_q;

  // tag and pin release after the last beat
  logic   last_beat_taken;
  logic   tag_free_valid_q;
  tag_t   tag_free_q;
  logic   unpin_valid_q;
  wbidx_t unpin_line_q;

  assign last_beat_taken = stage_valid_q && up_rdata_ready && stage_q.beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_free_valid_q <= 1'b0;
      unpin_valid_q    <= 1'b0;
    end else begin
      tag_free_valid_q <= last_beat_taken;
      unpin_valid_q    <= last_beat_taken
          && (stage_q.done.from_wbuf || stage_q.done.link_valid);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_free_q   <= '0;
      unpin_line_q <= '0;
    end else if (last_beat_taken) begin
      tag_free_q   <= stage_q.done.tag;
      unpin_line_q <= stage_q.done.line;
    end
  end

  assign dp_ing_tag_free_valid = tag_free_valid_q;
  assign dp_ing_tag_free = tag_free_q;
  assign dp_ing_unpin_valid = unpin_valid_q;
  assign dp_ing_unpin_line = unpin_line_q;

  assign output_busy = !done_empty || stage_valid_q;

  logic unused_output;
  assign unused_output = ^{done_count, next_valid, next};

endmodule
