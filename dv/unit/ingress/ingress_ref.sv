package ingress_ref;
  import lbn_pkg::*;

  localparam int WrspSlots = 4;

  // what the reference sees of the channel in one cycle
  typedef struct {
    bit write;
    bit scrub;
    bit tag_busy;
    bit read_queued;
    bit write_found;
    bit write_granted;
    int write_line;
    bit write_full;
    int write_pins;
    bit read_space;
    bit forward_space;
    bit response_space;
    bit line_available;
  } view_t;

  // decision table of the ordering rules
  function automatic hz_action_e decide(view_t view);
    if (!view.write) begin
      if (view.tag_busy || view.write_granted) return HZ_HOLD;
      if (!view.write_found) return view.read_space ? HZ_READ_NEW : HZ_HOLD;
      if (view.write_pins >= PIN_MAX) return HZ_HOLD;
      if (view.write_full) return view.forward_space ? HZ_READ_FWD : HZ_HOLD;
      return view.read_space ? HZ_READ_LINK : HZ_HOLD;
    end
    if (view.read_queued || view.write_granted) return HZ_HOLD;
    if (!view.scrub && !view.response_space) return HZ_HOLD;
    if (view.write_found && view.write_pins == 0) return HZ_WRITE_MERGE;
    return view.line_available ? HZ_WRITE_NEW : HZ_HOLD;
  endfunction

endpackage
