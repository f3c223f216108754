package txq_model_pkg;

  import lbn_pkg::*;

  localparam int Depth = 32;
  localparam int Banks = 8;
  localparam int ReadQueue = 0;
  localparam int WriteQueue = 1;

  typedef struct {
    bit         valid;
    bit         critical;
    line_addr_t addr;
    bit         dep_valid;
    int         dep_index;
    bit         newest;
    bit         fill;
    bit         full;
    bit         old;
    bit         hit;
    tag_t       tag;
    bit         link_valid;
    wbidx_t     link_index;
  } entry_t;

  // inputs of one cycle
  typedef struct {
    line_addr_t     lookup;
    bit             lookup_write;
    bit             insert_valid;
    txq_ins_t       insert;
    bit             fill_set_valid;
    int             fill_set_index;
    bit             fill_done_valid;
    int             fill_done_index;
    bit             fill_done_full;
    bit [Banks-1:0] bank_empty;
    bit [Banks-1:0] bank_full;
    bit [Banks-1:0] tail_clear;
    bit [Banks-1:0] bank_block;
    bit             stop;
  } inputs_t;

  class txq_model;

    bit                    guard                            = 1;
    bit                    ecc                              = 1;
    int                    high_mark                        = 24;
    int                    low_mark                         = 8;
    int                    age_max                          = 512;
    int                    drain_max                        = 16;
    int                    streak_max                       = 4;
    int                    sig_width                        = 4;
    bit                    qos_en                           = 1;
    int                    run_max                          = 4;

    // state
    entry_t                queue           [    2] [Depth];
    bit                    tail_valid      [Banks];
    row_t                  tail_row        [Banks];
    int                    streak          [Banks];
    int                    pointer         [    2];
    int                    critical_pointer;
    int                    run_count;
    bit                    critical_queued;
    int                    age             [    2];
    bit                    write_mode;
    bit                    read_owed;
    int                    drain_count;
    bit                    grant_q_valid;
    int                    grant_q_queue;
    int                    grant_q_index;
    bit                    grant_q_hit;

    // what the scan sees of the previous cycle
    bit        [Banks-1:0] last_empty;
    bit        [Banks-1:0] last_full;
    bit        [Banks-1:0] last_block;
    bit        [Banks-1:0] last_pushed;
    bit                    last_miss_waits [Banks];
    bit                    last_hit_ready  [Banks];

    // results of evaluate() for the current cycle
    bit                    push_valid;
    bq_entry_t             push;
    int                    push_bank;
    bit                    push_hit;
    bit                    guard_cancel;
    bit        [Depth-1:0] read_match;
    bit        [Depth-1:0] write_match;
    bit                    match_dep_valid;
    int                    match_dep_index;
    bit                    match_full;
    bit                    match_granted;
    int                    match_count;
    bit        [Banks-1:0] pend_hit;
    bit        [Banks-1:0] pend_miss;
    bit                    read_space;
    int                    count           [    2];
    bit                    waiting         [    2] [Depth];
    bit                    ready           [    2] [Depth];
    bit                    eligible        [    2] [Depth];
    bit                    old_waiting     [    2];
    bit                    urgent          [    2];
    bit                    any_read_ready;
    bit                    write_turn;
    bit                    miss_waits      [Banks];
    bit                    hit_ready       [Banks];
    bit                    streak_full     [Banks];
    bit                    grant_valid;
    int                    grant_queue;
    int                    grant_index;
    bit                    scanned_critical[Depth];
    int                    critical_pick;
    int                    ordinary_pick;
    bit                    pick_critical;

    function void reset();
      for (int q = 0; q < 2; q++) begin
        for (int i = 0; i < Depth; i++) queue[q][i] = '{default: 0};
        pointer[q] = 0;
        age[q] = 0;
      end
      for (int b = 0; b < Banks; b++) begin
        tail_valid[b] = 0;
        tail_row[b] = 0;
        streak[b] = 0;
        last_miss_waits[b] = 0;
        last_hit_ready[b] = 0;
      end
      last_empty = '1;
      last_full = '0;
      last_block = '0;
      last_pushed = '0;
      critical_pointer = 0;
      run_count = 0;
      critical_queued = 0;
      write_mode = 0;
      read_owed = 0;
      drain_count = 0;
      grant_q_valid = 0;
      grant_q_queue = 0;
      grant_q_index = 0;
      grant_q_hit = 0;
    endfunction

    // the predicted bit, which the scan and the page policy use
    function bit is_hit(entry_t e);
      return e.hit;
    endfunction

    function bit exact_hit(line_addr_t addr);
      return tail_valid[addr.bank] && tail_row[addr.bank] == addr.row;
    endfunction

    function bit same_signature(row_t a, row_t b);
      row_t mask = row_t'((1 << sig_width) - 1);
      return (a & mask) == (b & mask);
    endfunction

    function bit is_granted(int q, int i);
      return grant_q_valid && grant_q_queue == q && grant_q_index == i;
    endfunction

    function bit is_pushed(int q, int i);
      return push_valid && grant_q_queue == q && grant_q_index == i;
    endfunction

    function int round_robin(int q);
      for (int k = 0; k < Depth; k++) begin
        int i = (pointer[q] + k) % Depth;
        if (eligible[q][i]) return i;
      end
      return -1;
    endfunction

    // one read class, from its own pointer
    function int class_round_robin(bit critical);
      int start = critical ? critical_pointer : pointer[ReadQueue];
      for (int k = 0; k < Depth; k++) begin
        int i = (start + k) % Depth;
        if (eligible[ReadQueue][i] && scanned_critical[i] == critical) return i;
      end
      return -1;
    endfunction

    // everything the queues show in one cycle, from the state at its start
    function void evaluate(inputs_t in);
      int granted_bank;
      int served;
      int read_pick;
      int write_pick;

      // stage 3, with the guard decided on the exact tail row
      push_valid = 0;
      push = '0;
      push_bank = -1;
      push_hit = 0;
      guard_cancel = 0;
      granted_bank = -1;
      if (grant_q_valid) begin
        entry_t e = queue[grant_q_queue][grant_q_index];
        granted_bank = int'(e.addr.bank);
        push_bank = int'(e.addr.bank);
        push_hit = exact_hit(e.addr);
        // a grant on a predicted hit that misses waits as a miss, even for an
        // empty bank queue
        guard_cancel = guard && !push_hit && (grant_q_hit || !in.bank_empty[e.addr.bank]);
        push_valid = !(grant_q_queue == WriteQueue && e.fill) && !guard_cancel;
        push.addr = e.addr;
        if (grant_q_queue == WriteQueue) begin
          push.kind = (ecc && !e.full) ? TXN_RMW : TXN_WRITE;
          push.wr_line = wbidx_t'(grant_q_index);
        end else begin
          push.kind = TXN_READ;
          push.tag = e.tag;
          push.link_valid = e.link_valid;
          push.link_idx = e.link_index;
          push.critical = e.critical;
        end
      end

      // lookup
      read_match = '0;
      write_match = '0;
      match_dep_valid = 0;
      match_dep_index = 0;
      match_full = 0;
      match_granted = 0;
      match_count = 0;
      for (int i = 0; i < Depth; i++) begin
        if (queue[ReadQueue][i].valid && queue[ReadQueue][i].addr.bank == in.lookup.bank &&
            queue[ReadQueue][i].addr.col == in.lookup.col &&
            same_signature(queue[ReadQueue][i].addr.row, in.lookup.row)) begin
          read_match[i] = 1;
        end
        if (queue[WriteQueue][i].valid && queue[WriteQueue][i].newest &&
            queue[WriteQueue][i].addr == in.lookup) begin
          write_match[i] = 1;
          match_count++;
          match_dep_valid = queue[WriteQueue][i].dep_valid;
          match_dep_index = match_dep_valid ? queue[WriteQueue][i].dep_index : 0;
          match_full = queue[WriteQueue][i].full;
          match_granted = is_granted(WriteQueue, i);
        end
      end

      // occupancy
      for (int q = 0; q < 2; q++) begin
        count[q] = 0;
        for (int i = 0; i < Depth; i++) if (queue[q][i].valid) count[q]++;
      end
      read_space = count[ReadQueue] < Depth;

      // epochs and readiness
      for (int q = 0; q < 2; q++) begin
        old_waiting[q] = 0;
        for (int i = 0; i < Depth; i++) begin
          entry_t e = queue[q][i];
          waiting[q][i] = e.valid && !e.fill && !e.dep_valid;
          if (waiting[q][i] && e.old) old_waiting[q] = 1;
        end
        urgent[q] = old_waiting[q] && age[q] >= age_max;
        for (int i = 0; i < Depth; i++) begin
          ready[q][i] = waiting[q][i] && (queue[q][i].old || !urgent[q]);
        end
      end
      any_read_ready = 0;
      for (int i = 0; i < Depth; i++) if (ready[ReadQueue][i]) any_read_ready = 1;

      // page hints from the ready entries, the granted one included
      pend_hit  = '0;
      pend_miss = '0;
      for (int q = 0; q < 2; q++) begin
        for (int i = 0; i < Depth; i++) begin
          if (!ready[q][i]) continue;
          if (queue[q][i].hit) pend_hit[queue[q][i].addr.bank] = 1;
          else pend_miss[queue[q][i].addr.bank] = 1;
        end
      end

      // admission
      write_turn = write_mode && drain_count < drain_max;
      served = write_turn ? WriteQueue : ReadQueue;
      for (int b = 0; b < Banks; b++) begin
        miss_waits[b] = 0;
        hit_ready[b]  = 0;
        for (int i = 0; i < Depth; i++) begin
          entry_t e = queue[served][i];
          if (int'(e.addr.bank) != b || !ready[served][i]) continue;
          if (e.hit) hit_ready[b] = 1;
          else miss_waits[b] = 1;
        end
        streak_full[b] = last_miss_waits[b] && streak[b] >= streak_max;
      end

      // bank state and summaries of the previous cycle; a push into a bank
      // queue that was not empty may have filled it
      for (int q = 0; q < 2; q++) begin
        for (int i = 0; i < Depth; i++) begin
          entry_t e = queue[q][i];
          int b = int'(e.addr.bank);
          bit filling = last_pushed[b] && !last_empty[b];
          bit room = last_empty[b] && !last_pushed[b];
          bit accepts = !last_full[b] && !last_block[b] && !filling && !in.stop &&
              b != granted_bank;
          bit admitted;
          if (!guard) admitted = accepts;
          else if (is_hit(e)) admitted = accepts && !streak_full[b];
          else admitted = accepts && room && !(last_hit_ready[b] && !streak_full[b]);
          eligible[q][i] = ready[q][i] && admitted;
        end
      end

      // read classes; a read that a waiting write matches is scanned as critical
      for (int i = 0; i < Depth; i++) begin
        bit holds = in.lookup_write && critical_queued && read_match[i];
        scanned_critical[i] = qos_en && (queue[ReadQueue][i].critical || holds);
      end
      critical_pick = class_round_robin(1);
      ordinary_pick = class_round_robin(0);
      pick_critical = critical_pick >= 0 &&
          !(run_count >= (run_max == 0 ? 1 : run_max) && ordinary_pick >= 0);

      // grant
      read_pick   = pick_critical ? critical_pick : ordinary_pick;
      write_pick  = round_robin(WriteQueue);
      grant_valid = 1;
      if (write_turn ? write_pick >= 0 : read_pick < 0 && write_pick >= 0) begin
        grant_queue = WriteQueue;
        grant_index = write_pick;
      end else if (read_pick >= 0) begin
        grant_queue = ReadQueue;
        grant_index = read_pick;
      end else begin
        grant_valid = 0;
        grant_queue = 0;
        grant_index = 0;
      end
    endfunction

    function int free_read_entry();
      for (int i = 0; i < Depth; i++) if (!queue[ReadQueue][i].valid) return i;
      return -1;
    endfunction

    // state at the end of the cycle
    function void step(inputs_t in);
      entry_t next[2][Depth];
      bit drain_limit;
      bit mode_start;
      bit owed_start;

      next = queue;

      // critical read queued, from the entries at the start of the cycle
      critical_queued = in.insert_valid && !in.insert.write && in.insert.critical;
      for (int i = 0; i < Depth; i++) begin
        if (queue[ReadQueue][i].valid && queue[ReadQueue][i].critical) critical_queued = 1;
      end

      // run of critical grants past an eligible ordinary read
      if (!qos_en || (grant_valid && grant_queue == ReadQueue && !pick_critical)) run_count = 0;
      else if (grant_valid && grant_queue == ReadQueue && ordinary_pick >= 0) run_count++;

      // push
      if (push_valid) begin
        next[grant_q_queue][grant_q_index].valid = 0;
        next[grant_q_queue][grant_q_index].old   = 0;
        if (grant_q_queue == WriteQueue) begin
          for (int q = 0; q < 2; q++) begin
            for (int i = 0; i < Depth; i++) begin
              if (next[q][i].dep_valid && next[q][i].dep_index == grant_q_index) begin
                next[q][i].dep_valid = 0;
              end
            end
          end
        end
      end

      // streak counters
      for (int b = 0; b < Banks; b++) begin
        if (!miss_waits[b]) streak[b] = 0;
        else if (push_valid && push_bank == b)
          streak[b] = push_hit ? (streak[b] < 15 ? streak[b] + 1 : 15) : 0;
      end

      // a cancelled grant stays queued as a miss
      if (guard_cancel) next[grant_q_queue][grant_q_index].hit = 0;

      // tail rows, with the signature broadcast when a push changes the row
      for (int b = 0; b < Banks; b++) begin
        if (push_valid && push_bank == b) begin
          tail_valid[b] = 1;
          tail_row[b]   = push.addr.row;
          for (int q = 0; q < 2 && !push_hit; q++) begin
            for (int i = 0; i < Depth; i++) begin
              if (int'(next[q][i].addr.bank) == b) begin
                next[q][i].hit = same_signature(next[q][i].addr.row, push.addr.row);
              end
            end
          end
        end else if (in.tail_clear[b]) begin
          tail_valid[b] = 0;
          for (int q = 0; q < 2; q++) begin
            for (int i = 0; i < Depth; i++) begin
              if (int'(next[q][i].addr.bank) == b) next[q][i].hit = 0;
            end
          end
        end
      end

      // epochs
      for (int q = 0; q < 2; q++) begin
        for (int i = 0; i < Depth; i++) begin
          if (!old_waiting[q]) next[q][i].old = waiting[q][i] && !is_pushed(q, i);
          else if (is_pushed(q, i)) next[q][i].old = 0;
        end
        if (!old_waiting[q]) age[q] = 0;
        else if (age[q] < 1023) age[q]++;
      end

      // insert
      if (in.insert_valid) begin
        int q = in.insert.write ? WriteQueue : ReadQueue;
        int i = in.insert.write ? int'(in.insert.wr_line) : free_read_entry();
        entry_t e = '{default: 0};
        e.valid = 1;
        e.critical = !in.insert.write && in.insert.critical;
        e.addr = in.insert.addr;
        e.dep_valid = in.insert.dep_valid && !(push_valid && grant_q_queue == WriteQueue &&
                                               int'(in.insert.dep_idx) == grant_q_index);
        e.dep_index = int'(in.insert.dep_idx);
        e.newest = in.insert.write;
        e.fill = in.insert.write;
        e.hit = exact_hit(in.insert.addr);
        e.tag = in.insert.tag;
        e.link_valid = in.insert.link_valid;
        e.link_index = in.insert.link_idx;
        next[q][i] = e;
        if (in.insert.write && in.insert.dep_valid) next[WriteQueue][in.insert.dep_idx].newest = 0;
      end

      // fills
      if (in.fill_done_valid) begin
        next[WriteQueue][in.fill_done_index].fill = 0;
        next[WriteQueue][in.fill_done_index].full |= in.fill_done_full;
      end
      if (in.fill_set_valid) next[WriteQueue][in.fill_set_index].fill = 1;

      // drain mode, every rule on the values at the start of the cycle
      drain_limit = drain_count >= drain_max;
      mode_start  = write_mode;
      owed_start  = read_owed;

      if (mode_start) begin
        write_mode = !(drain_limit || (count[WriteQueue] <= low_mark && !urgent[WriteQueue]));
      end else begin
        write_mode = !owed_start && (count[WriteQueue] >= high_mark || urgent[WriteQueue]);
      end

      if (push_valid && grant_q_queue == ReadQueue || count[ReadQueue] == 0) read_owed = 0;
      else if (mode_start && drain_limit) read_owed = 1;

      if (!mode_start) drain_count = 0;
      else if (grant_valid && grant_queue == ReadQueue) drain_count = 0;
      else if (grant_valid && write_turn && any_read_ready) drain_count++;

      // bank view of the next cycle
      last_empty  = in.bank_empty;
      last_full   = in.bank_full;
      last_block  = in.bank_block;
      last_pushed = '0;
      if (push_valid) last_pushed[push_bank] = 1'b1;
      last_miss_waits = miss_waits;
      last_hit_ready  = hit_ready;

      // scan pointer and grant register
      if (grant_valid && grant_queue == ReadQueue && pick_critical)
        critical_pointer = (grant_index + 1) % Depth;
      else if (grant_valid) pointer[grant_queue] = (grant_index + 1) % Depth;
      grant_q_valid = grant_valid;
      grant_q_queue = grant_queue;
      grant_q_index = grant_index;
      grant_q_hit = grant_valid && is_hit(queue[grant_queue][grant_index]);

      queue = next;
    endfunction

  endclass

endpackage
