module lbn_sched_class
  import lbn_pkg::*;
#(
    localparam int unsigned RunWidth = 4
) (
    input logic clk,
    input logic rst_n,

    // settings
    input logic                sch_cls_qos_en,
    input logic [RunWidth-1:0] sch_cls_run_max,

    // heads
    input bank_order_t          sch_cls_older,
    input logic [NUM_BANKS-1:0] sch_cls_head_critical,
    input logic [NUM_BANKS-1:0] sch_cls_wait_read,
    input logic [NUM_BANKS-1:0] sch_cls_urgent,

    // line pick
    input  logic [NUM_BANKS-1:0] sch_cls_line_cand,
    input  logic [NUM_BANKS-1:0] sch_cls_line_write,
    input  logic [NUM_BANKS-1:0] sch_cls_line_pick,
    input  logic                 sch_cls_line_start,
    output logic [NUM_BANKS-1:0] cls_sch_hold_write,
    output logic [NUM_BANKS-1:0] cls_sch_pick_cand
);

  typedef logic [RunWidth-1:0] run_t;

  // Classes of the heads are taken from the previous cycle, like the waiting
  // heads. A head that has just arrived counts as ordinary for one cycle.
  logic [NUM_BANKS-1:0] critical_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      critical_q <= '0;
    end else begin
      critical_q <= sch_cls_head_critical;
    end
  end

  // hold of write heads younger than a waiting critical read
  logic [NUM_BANKS-1:0] wait_critical;
  logic [NUM_BANKS-1:0] older_critical;

  always_comb begin
    wait_critical = sch_cls_wait_read & critical_q & {NUM_BANKS{sch_cls_qos_en}};
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      older_critical[bank] = 1'b0;
      for (int other = 0; other < NUM_BANKS; other++) begin
        if (other != bank && bank_older(sch_cls_older, other, bank)) begin
          older_critical[bank] = older_critical[bank] || wait_critical[other];
        end
      end
    end
  end

  // The hits of a bank whose refresh or RFM is urgent are never held, so the
  // bank closes in time under a steady stream of critical reads.
  assign cls_sch_hold_write = older_critical & ~sch_cls_urgent;

  // Critical pick. While a critical read head is free and the run limit is
  // not reached, the ordinary read heads are left out of the age pick, so a
  // write keeps its place by age and a held head is never chosen.
  logic run_at_limit_q;
  logic [NUM_BANKS-1:0] critical_free;
  logic [NUM_BANKS-1:0] ordinary_free;
  logic class_order;

  always_comb begin
    critical_free = sch_cls_line_cand & ~sch_cls_line_write & critical_q;
    ordinary_free = sch_cls_line_cand & ~sch_cls_line_write & ~critical_q;
    class_order = sch_cls_qos_en && !run_at_limit_q && |critical_free;
    cls_sch_pick_cand = sch_cls_line_cand & ~(ordinary_free & {NUM_BANKS{class_order}});
  end

  // Run count of critical lines started while an ordinary read head was
  // free. It is updated in the cycle after a start, in which no line starts.
  logic start_q;
  logic start_class_q;
  logic start_ordinary_q;
  run_t run_limit;
  run_t run_count_q;
  run_t run_count_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q          <= 1'b0;
      start_class_q    <= 1'b0;
      start_ordinary_q <= 1'b0;
    end else begin
      start_q          <= sch_cls_line_start;
      start_class_q    <= class_order && |ordinary_free && |(sch_cls_line_pick & critical_free);
      start_ordinary_q <= |(sch_cls_line_pick & ordinary_free);
    end
  end

  always_comb begin
    run_limit = (sch_cls_run_max == '0) ? run_t'(1) : sch_cls_run_max;
    run_count_next = run_count_q;
    if (!sch_cls_qos_en) run_count_next = '0;
    else if (start_q && start_class_q) run_count_next = run_count_q + run_t'(1);
    else if (start_q && start_ordinary_q) run_count_next = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_count_q <= '0;
    end else if (start_q || !sch_cls_qos_en) begin
      run_count_q <= run_count_next;
    end
  end

  // The limit flag is registered to keep the setting off the line pick, so a
  // new run limit applies one cycle late.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_at_limit_q <= 1'b0;
    end else begin
      run_at_limit_q <= run_count_next >= run_limit;
    end
  end

endmodule
