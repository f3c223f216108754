module lbn_txq_entries #(
    parameter int unsigned DEPTH = 32,
    parameter int unsigned NUM_BANKS = 8,
    parameter int unsigned ROW_W = 16,
    parameter int unsigned COL_W = 2,
    parameter int unsigned SIG_W = 2,
    parameter int unsigned DEP_W = 5,
    parameter bit WRITE = 1'b0,
    localparam int unsigned IndexWidth = DEPTH > 1 ? unsigned'($clog2(DEPTH)) : 1,
    localparam int unsigned BankWidth = NUM_BANKS > 1 ? unsigned'($clog2(NUM_BANKS)) : 1,
    localparam int unsigned KeyWidth = WRITE ? ROW_W : SIG_W,
    localparam int unsigned AgeWidth = 10
) (
    input logic clk,
    input logic rst_n,
    input logic [AgeWidth-1:0] age_max,

    input  logic [    ROW_W-1:0] lookup_row,
    input  logic [BankWidth-1:0] lookup_bank,
    input  logic [    COL_W-1:0] lookup_col,
    output logic [    DEPTH-1:0] lookup_match,
    output logic                 lookup_dep_valid,
    output logic [    DEP_W-1:0] lookup_dep_index,
    output logic                 lookup_full,
    output logic                 lookup_granted,

    input logic                  insert_valid,
    input logic [IndexWidth-1:0] insert_index,
    input logic [     ROW_W-1:0] insert_row,
    input logic [ BankWidth-1:0] insert_bank,
    input logic [     COL_W-1:0] insert_col,
    input logic                  insert_hit,
    input logic                  insert_dep_valid,
    input logic [     DEP_W-1:0] insert_dep_index,

    input logic                  newest_clear_valid,
    input logic [IndexWidth-1:0] newest_clear_index,
    input logic                  fill_set_valid,
    input logic [IndexWidth-1:0] fill_set_index,
    input logic                  fill_done_valid,
    input logic [IndexWidth-1:0] fill_done_index,
    input logic                  fill_done_full,

    input logic [DEPTH-1:0] grant_q,
    input logic             push_try,
    input logic             push_go,
    input logic             push_cancel_miss,
    input logic             dep_clear_try,
    input logic [DEP_W-1:0] dep_clear_index,

    input logic                 broadcast_valid,
    input logic [BankWidth-1:0] broadcast_bank,
    input logic [    SIG_W-1:0] broadcast_sig,
    input logic [NUM_BANKS-1:0] tail_clear,

    input logic [NUM_BANKS-1:0] hit_admit,
    input logic [NUM_BANKS-1:0] miss_admit,

    input  logic [    DEPTH-1:0] pick,
    output logic [NUM_BANKS-1:0] pick_bank,
    output logic                 pick_hit,

    output logic [    DEPTH-1:0] valid,
    output logic [    DEPTH-1:0] eligible,
    output logic [    DEPTH-1:0] fill_pending,
    output logic [NUM_BANKS-1:0] hit_ready,
    output logic [NUM_BANKS-1:0] miss_ready,
    output logic                 any_ready,
    output logic                 urgent,

    output logic selected_full
);

  localparam logic [AgeWidth-1:0] AgeLast = '1;

  // A read entry keeps the row signature as its key and a write entry the
  // whole row, whose low bits are then its signature.
  typedef struct packed {
    logic [KeyWidth-1:0]  key;
    logic [BankWidth-1:0] bank;
    logic [COL_W-1:0]     col;
    logic [DEP_W-1:0]     dep_index;
  } fields_t;

  // entry flops, of which only valid is reset because it qualifies the rest
  logic    [    DEPTH-1:0] valid_q;
  logic    [ KeyWidth-1:0] key_q            [DEPTH];
  logic    [BankWidth-1:0] bank_q           [DEPTH];
  logic    [    COL_W-1:0] col_q            [DEPTH];
  logic    [    DEPTH-1:0] hit_q;
  logic    [    DEPTH-1:0] dep_valid_q;
  logic    [    DEP_W-1:0] dep_index_q      [DEPTH];
  logic    [    DEPTH-1:0] fill_q;
  logic    [    DEPTH-1:0] full_q;
  logic    [    DEPTH-1:0] newest_q;
  logic    [    DEPTH-1:0] old_q;
  logic    [ AgeWidth-1:0] age_q;
  logic    [ AgeWidth-1:0] age_next;
  logic                    age_reached_next;
  logic                    age_reached_q;
  logic    [    DEPTH-1:0] ready_q;

  fields_t                 insert_fields;
  logic    [    DEPTH-1:0] insert_here;
  logic    [    DEPTH-1:0] pushing;
  logic    [    DEPTH-1:0] leaving;
  logic                    dep_clear_valid;
  logic    [    DEPTH-1:0] waiting;
  logic    [    DEPTH-1:0] valid_next;
  logic    [    DEPTH-1:0] fill_next;
  logic    [    DEPTH-1:0] dep_valid_next;
  logic    [    DEPTH-1:0] fill_kept;
  logic    [    DEPTH-1:0] dep_valid_kept;
  logic    [    DEPTH-1:0] waiting_next;
  logic    [    DEPTH-1:0] old_next;
  logic    [    DEPTH-1:0] ready_next;
  logic    [NUM_BANKS-1:0] bank_onehot      [DEPTH];
  logic                    old_any;
  logic    [    DEPTH-1:0] old_held;
  logic    [    DEPTH-1:0] dep_valid_leave;
  logic                    old_any_stay;
  logic                    old_any_leave;
  logic                    urgent_next;

  always_comb begin
    for (int unsigned index = 0; index < DEPTH; index++) begin
      insert_here[index] = insert_valid && insert_index == IndexWidth'(index);
      bank_onehot[index] = NUM_BANKS'(1) << bank_q[index];
    end
  end

  assign insert_fields = '{
          key: insert_row[KeyWidth-1:0],
          bank: insert_bank,
          col: insert_col,
          dep_index: insert_dep_index
      };

  // The guard decides the push late in the cycle, so push_go is kept to the
  // last gates of every term that depends on it.
  assign leaving = grant_q & {DEPTH{push_try}};
  assign pushing = leaving & {DEPTH{push_go}};
  assign dep_clear_valid = dep_clear_try && push_go;

  // per-entry state
  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry
    logic    entry_clk;
    fields_t fields_q;
    logic    hit_enable;
    logic    hit_next;
    logic    dep_clear_here;
    logic    dep_enable;

    assign valid_next[entry] = insert_here[entry] || (valid_q[entry] && !pushing[entry]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q[entry] <= 1'b0;
      end else if (insert_here[entry] || pushing[entry]) begin
        valid_q[entry] <= insert_here[entry];
      end
    end

    // insert-only fields behind the entry's clock gate
    lbn_clock_gate u_entry_gate (
        .clk      (clk),
        .enable   (insert_here[entry]),
        .gated_clk(entry_clk)
    );

    always_ff @(posedge entry_clk) begin
      fields_q <= insert_fields;
    end

    assign key_q[entry] = fields_q.key;
    assign bank_q[entry] = fields_q.bank;
    assign col_q[entry] = fields_q.col;
    assign dep_index_q[entry] = fields_q.dep_index;

    // predicted row-hit bit
    always_comb begin
      hit_enable = 1'b1;
      if (insert_here[entry]) begin
        hit_next = insert_hit;
      end else if (grant_q[entry] && push_cancel_miss) begin
        hit_next = 1'b0;
      end else if (broadcast_valid && bank_q[entry] == broadcast_bank) begin
        hit_next = key_q[entry][SIG_W-1:0] == broadcast_sig;
      end else if (tail_clear[bank_q[entry]]) begin
        hit_next = 1'b0;
      end else begin
        hit_enable = 1'b0;
        hit_next   = hit_q[entry];
      end
    end

    always_ff @(posedge clk) begin
      if (hit_enable) hit_q[entry] <= hit_next;
    end

    // dependency on a write entry
    assign dep_clear_here = dep_clear_valid && dep_index_q[entry] == dep_clear_index;
    assign dep_valid_leave[entry] = dep_valid_q[entry] &&
        !(dep_clear_try && dep_index_q[entry] == dep_clear_index);
    assign dep_enable = insert_here[entry] || dep_clear_here;
    assign dep_valid_kept[entry] = dep_valid_q[entry] && !dep_clear_here;
    assign dep_valid_next[entry] = insert_here[entry] ? insert_dep_valid : dep_valid_kept[entry];

    always_ff @(posedge clk) begin
      if (dep_enable) dep_valid_q[entry] <= dep_valid_next[entry];
    end
  end

  // write-only fields
  if (WRITE) begin : g_write
    for (genvar entry = 0; entry < DEPTH; entry++) begin : g_write_entry
      logic fill_set_here;
      logic fill_done_here;
      logic fill_enable;
      logic newest_clear_here;

      assign fill_set_here = fill_set_valid && fill_set_index == IndexWidth'(entry);
      assign fill_done_here = fill_done_valid && fill_done_index == IndexWidth'(entry);
      assign newest_clear_here = newest_clear_valid && newest_clear_index == IndexWidth'(entry);

      // a coalescing write wins over a fill finishing in the same cycle
      assign fill_enable = insert_here[entry] || fill_set_here || fill_done_here;
      assign fill_kept[entry] = fill_set_here || (fill_q[entry] && !fill_done_here);
      assign fill_next[entry] = insert_here[entry] || fill_kept[entry];

      always_ff @(posedge clk) begin
        if (fill_enable) fill_q[entry] <= fill_next[entry];
      end

      always_ff @(posedge clk) begin
        if (insert_here[entry] || fill_done_here) begin
          full_q[entry] <= !insert_here[entry] && (full_q[entry] || fill_done_full);
        end
      end

      always_ff @(posedge clk) begin
        if (insert_here[entry] || newest_clear_here) newest_q[entry] <= insert_here[entry];
      end
    end
  end else begin : g_read
    logic inputs_unused;

    assign fill_q = '0;
    assign fill_next = '0;
    assign fill_kept = '0;
    assign full_q = '0;
    assign newest_q = '1;
    assign inputs_unused = ^{
        newest_clear_valid,
        newest_clear_index,
        fill_set_valid,
        fill_set_index,
        fill_done_valid,
        fill_done_index,
        fill_done_full
    };
  end

  // age epoch: the entries waiting unblocked when it starts are old, and once
  // the epoch is older than age_max only old entries stay eligible
  assign waiting  = valid_q & ~fill_q & ~dep_valid_q;
  assign old_any  = |(old_q & waiting);

  assign old_held = (old_any ? old_q : waiting) & valid_q;
  assign old_next = old_held & ~pushing;

  always_ff @(posedge clk) begin
    old_q <= old_next;
  end

  // the limit compare is registered from the next age, off the scan path
  assign age_next = !old_any ? '0 : age_q == AgeLast ? age_q : age_q + AgeWidth'(1);
  assign age_reached_next = age_next >= age_max;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q <= '0;
      age_reached_q <= 1'b0;
    end else begin
      age_q <= age_next;
      age_reached_q <= age_reached_next;
    end
  end

  assign urgent = old_any && age_reached_q;

  // The entry part of eligibility is registered from the next entry state,
  // so the scan starts from flops. It matches the ready term of the current
  // state in every cycle, and only the bank masks are applied after it.
  assign waiting_next = valid_next & ~fill_next & ~dep_valid_next;

  // An insert always lands on a free entry, which is not old, so the next
  // epoch flag is taken from the entries already held. This keeps the late
  // insert from the ingress off the epoch and urgency terms. The flag is
  // formed for both outcomes of the push and selected by it.
  assign old_any_stay = |(old_held & ~fill_kept & ~dep_valid_q);
  assign old_any_leave = |(old_held & ~leaving & ~fill_kept & ~dep_valid_leave);
  assign urgent_next = (push_go ? old_any_leave : old_any_stay) && age_reached_next;
  assign ready_next = waiting_next & (old_next | {DEPTH{!urgent_next}});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= '0;
    end else begin
      ready_q <= ready_next;
    end
  end

  // eligibility
  assign any_ready = |ready_q;

  always_comb begin
    for (int unsigned index = 0; index < DEPTH; index++) begin
      eligible[index] = ready_q[index] &&
          (hit_q[index] ? hit_admit[bank_q[index]] : miss_admit[bank_q[index]]);
    end
  end

  // per-bank summaries of the ready entries
  always_comb begin
    hit_ready  = '0;
    miss_ready = '0;
    for (int unsigned index = 0; index < DEPTH; index++) begin
      hit_ready = hit_ready | (bank_onehot[index] & {NUM_BANKS{ready_q[index] && hit_q[index]}});
      miss_ready = miss_ready | (bank_onehot[index] & {NUM_BANKS{ready_q[index] && !hit_q[index]}});
    end
  end

  // Write entries compare the whole line. Read entries compare bank, column
  // and signature, so a read of another row can hold a write. The granted
  // entry still matches in its push cycle, which keeps the push decision off
  // the lookup, and lookup_granted tells the ingress to hold the request.
  always_comb begin
    for (int unsigned index = 0; index < DEPTH; index++) begin
      lookup_match[index] = valid_q[index] && newest_q[index] &&
          key_q[index] == lookup_row[KeyWidth-1:0] && bank_q[index] == lookup_bank &&
          col_q[index] == lookup_col;
    end
  end

  always_comb begin
    lookup_dep_index = '0;
    for (int unsigned index = 0; index < DEPTH; index++) begin
      lookup_dep_index = lookup_dep_index | (dep_index_q[index] & {DEP_W{lookup_match[index]}});
    end
  end

  assign lookup_dep_valid = |(lookup_match & dep_valid_q);
  assign lookup_full = |(lookup_match & full_q);
  assign lookup_granted = |(lookup_match & grant_q);

  // bank and hit bit of the scan pick, for the grant register
  always_comb begin
    pick_bank = '0;
    for (int unsigned index = 0; index < DEPTH; index++) begin
      pick_bank = pick_bank | (bank_onehot[index] & {NUM_BANKS{pick[index]}});
    end
  end

  assign pick_hit = |(pick & hit_q);

  // granted entry
  assign selected_full = |(grant_q & full_q);

  assign valid = valid_q;
  assign fill_pending = fill_q;

  if (!WRITE && ROW_W > KeyWidth) begin : g_row_unused
    logic row_unused;
    assign row_unused = ^{insert_row[ROW_W-1:KeyWidth], lookup_row[ROW_W-1:KeyWidth]};
  end

endmodule
