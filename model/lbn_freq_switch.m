const
  CHANNELS: 2;
  CODES: 3;
  RESETS: 3;
  DEPTH: 2 * RESETS + 2;
  SET_A: 0;

  -- post-reset clock handshake: 0 always run it and take any acknowledge,
  -- 1 run it only if the code in force differs, 2 always run it and retry
  -- until the code at the acknowledge is set A's
  POST_RESET_RULE: 2;

  -- setting one of these to false restores the earlier rule
  ACK_QUIET: true;
  RESET_QUIET: true;
  CODE_FILTERED: true;
  REFUSE_CODE_FIRST: true;
  INIT_START_FALLS_AT_READY: true;

  -- assumptions on the PHY
  PHY_CODE_AT_FALL: true;
  PHY_LOSES_LOCK: true;
  PHY_EARLY_LOCK: false;

type
  channel_t: 0..CHANNELS - 1;
  code_t: 0..CODES - 1;
  set_t: 0..1;
  resets_t: 0..RESETS;
  flight_t: 0..DEPTH;
  slot_t: 0..DEPTH - 1;

  request_t: enum { REQUEST_NONE, REQUEST_UPDATE, REQUEST_SWITCH };

  group_state_t: enum {
    GROUP_RESET,
    GROUP_RESET_CLOCK,
    GROUP_RESET_RETRY,
    GROUP_RESET_END,
    GROUP_IDLE,
    GROUP_UPDATE,
    GROUP_UPDATE_LOAD,
    GROUP_UPDATE_RELEASE,
    GROUP_QUIESCE,
    GROUP_ACCEPT,
    GROUP_REFUSE,
    GROUP_REFUSE_STEP,
    GROUP_REFUSE_LOCK,
    GROUP_REFUSE_RELEASE,
    GROUP_LOAD,
    GROUP_CLOCK,
    GROUP_CLOCK_WAIT,
    GROUP_CLOCK_RETRY,
    GROUP_LOCK,
    GROUP_RELEASE
  };

  group_t: record
    state: group_state_t;
    active: set_t;
    active_code: code_t;
    codes: array [set_t] of code_t;
    target: set_t;
    saved_active: set_t;
    saved_code: code_t;
    request: request_t;
    start: boolean;
    frequency: code_t;
    clock_request: boolean;
    clock_code: code_t;
    clock_ready: boolean;
    ack_valid: boolean;
    channel_ack_seen: array [channel_t] of boolean;
    complete_seen: array [channel_t] of boolean;
  end;

  channel_state_t: enum {
    CHANNEL_INIT_HOLD,
    CHANNEL_INIT_LOCK,
    CHANNEL_RUN,
    CHANNEL_SELF_REFRESH,
    CHANNEL_UPDATE
  };

  channel_record_t: record
    state: channel_state_t;
    start: boolean;
    ack: boolean;
    code: code_t;
    load: boolean;
    request_seen: request_t;
    ready_seen: boolean;
  end;

  phy_state_t: enum { PHY_LOCKED, PHY_ACCEPTED, PHY_RELOCK };

  phy_t: record
    state: phy_state_t;
    code: code_t;
    target: code_t;
    start_seen: boolean;
    frequency_seen: code_t;
  end;

  source_state_t: enum { SOURCE_IDLE, SOURCE_CHANGE, SOURCE_CHANGED, SOURCE_ACK };

  source_t: record
    state: source_state_t;
    code: code_t;
    target: code_t;
  end;

  -- the crossings to and from the clock source hold every change on its way

  level_wire_t: record
    seen: boolean;
    flight: flight_t;
  end;

  clock_request_t: record
    request: boolean;
    code: code_t;
  end;

  clock_wire_t: record
    seen: clock_request_t;
    queue: array [slot_t] of clock_request_t;
    count: flight_t;
  end;

var
  group: group_t;
  channel: array [channel_t] of channel_record_t;
  phy: array [channel_t] of phy_t;
  source: source_t;
  clock_request: clock_wire_t;
  clock_ack: level_wire_t;
  resets_left: resets_t;

-- wires

function phy_complete(p: channel_t): boolean;
begin
  return phy[p].state = PHY_LOCKED;
end;

function source_ack(): boolean;
begin
  return source.state = SOURCE_ACK;
end;

function dfi_start(p: channel_t): boolean;
begin
  return channel[p].start | group.start;
end;

-- a register stage in one clock: the receiver sees each change before the
-- next, so a change is pending while the receiver's copy differs
function dfi_pending(p: channel_t): boolean;
begin
  return phy[p].start_seen != dfi_start(p) | phy[p].frequency_seen != group.frequency;
end;

function complete_pending(p: channel_t): boolean;
begin
  return group.complete_seen[p] != phy_complete(p);
end;

-- a fixed wait of the DFI round trip, so no change is still on its way
function dfi_settled(p: channel_t): boolean;
begin
  return !dfi_pending(p) & !complete_pending(p);
end;

function all_dfi_settled(): boolean;
begin
  return forall p: channel_t do dfi_settled(p) end;
end;

function all_complete_seen(level: boolean): boolean;
begin
  return forall p: channel_t do group.complete_seen[p] = level end;
end;

function all_channel_acks_seen(level: boolean): boolean;
begin
  return forall c: channel_t do group.channel_ack_seen[c] = level end;
end;

function phy_locked_at(p: channel_t; code: code_t): boolean;
begin
  return phy[p].state = PHY_LOCKED & phy[p].code = code;
end;

function clock_steady_at(code: code_t): boolean;
begin
  return source.state != SOURCE_CHANGE & source.code = code;
end;

-- checks

procedure check_clock_request();
begin
  if group.state = GROUP_RESET | group.state = GROUP_RESET_RETRY then
    if !group.ack_valid | clock_ack.seen then
      error "post-reset clock request before the synchronized acknowledge was low";
    end;
  else
    for c: channel_t do
      if channel[c].state != CHANNEL_SELF_REFRESH | !channel[c].ack then
        error "clock request while a channel is not in self-refresh";
      end;
    end;
    for p: channel_t do
      if phy[p].state != PHY_ACCEPTED then
        error "clock request before every PHY accepted";
      end;
    end;
  end;
end;

procedure check_in_use(c: channel_t);
begin
  if !phy_locked_at(c, source.code) | !clock_steady_at(channel[c].code) then
    error "channel uses the device with its PHY or clock at another code";
  end;
end;

procedure check_done();
begin
  if !clock_steady_at(group.active_code) then
    error "apply ends with the clock not at the active code";
  end;
  for p: channel_t do
    if !phy_locked_at(p, group.active_code) then
      error "apply ends with a PHY not locked at the active code";
    end;
  end;
end;

procedure check_clock_ready();
begin
  if source.state = SOURCE_CHANGE then
    error "clk_ready with a clock change in progress";
  end;
  if source.code != group.codes[SET_A] then
    error "clk_ready with the clock not at set A's code";
  end;
end;

-- what the receivers expect

function group_expects_channel_ack(level: boolean): boolean;
begin
  switch group.state
  case GROUP_QUIESCE, GROUP_UPDATE:
    return level;
  case GROUP_RELEASE, GROUP_REFUSE_RELEASE, GROUP_UPDATE_RELEASE:
    return !level;
  else
    return false;
  end;
end;

-- outside a switch the PHYs change only while the channels initialize,
-- which the group does not follow
function group_expects_complete(level: boolean): boolean;
begin
  switch group.state
  case GROUP_RESET, GROUP_RESET_CLOCK, GROUP_RESET_RETRY, GROUP_RESET_END,
       GROUP_IDLE, GROUP_UPDATE, GROUP_UPDATE_LOAD, GROUP_UPDATE_RELEASE, GROUP_QUIESCE:
    return true;
  case GROUP_ACCEPT:
    return !level;
  case GROUP_REFUSE, GROUP_REFUSE_STEP, GROUP_REFUSE_LOCK:
    return true;
  case GROUP_LOCK:
    return level;
  else
    return false;
  end;
end;

function channel_expects_complete(c: channel_t): boolean;
begin
  return channel[c].state = CHANNEL_INIT_HOLD | channel[c].state = CHANNEL_INIT_LOCK
    | channel[c].state = CHANNEL_SELF_REFRESH;
end;

function channel_expects_request(c: channel_t; value: request_t): boolean;
begin
  switch channel[c].state
  case CHANNEL_RUN, CHANNEL_INIT_HOLD, CHANNEL_INIT_LOCK:
    return channel[c].request_seen = REQUEST_NONE;
  else
    return value = REQUEST_NONE;
  end;
end;

-- synchronous deliveries

-- group and channel register the same wire in the same clock
procedure deliver_complete(p: channel_t);
begin
  if !group_expects_complete(phy_complete(p)) then
    error "dfi_init_complete change the group did not expect";
  end;
  if !channel_expects_complete(p) then
    error "dfi_init_complete change the channel did not expect";
  end;
  group.complete_seen[p] := phy_complete(p);
end;

procedure move_phy(p: channel_t; state: phy_state_t);
begin
  if complete_pending(p) then
    deliver_complete(p);
  end;
  phy[p].state := state;
end;

procedure deliver_dfi(p: channel_t);
begin
  if phy[p].start_seen & !dfi_start(p) then
    -- end of the handshake: relock at the clock now present
    if phy[p].state = PHY_ACCEPTED then
      if PHY_CODE_AT_FALL then
        phy[p].target := group.frequency;
      end;
      move_phy(p, PHY_RELOCK);
    end;
  elsif !phy[p].start_seen & dfi_start(p) then
    -- a new request before the relock ends is taken as accepted
    if phy[p].state = PHY_RELOCK then
      move_phy(p, PHY_ACCEPTED);
      if PHY_CODE_AT_FALL then
        undefine phy[p].target;
      else
        phy[p].target := group.frequency;
      end;
    end;
  end;
  phy[p].start_seen := dfi_start(p);
  phy[p].frequency_seen := group.frequency;
end;

procedure deliver_channel_ack(c: channel_t);
begin
  if !group_expects_channel_ack(channel[c].ack) then
    error "timing-set acknowledge the group did not expect";
  end;
  group.channel_ack_seen[c] := channel[c].ack;
end;

procedure deliver_request(c: channel_t);
begin
  if !channel_expects_request(c, group.request) then
    error "timing-set request change the channel did not expect";
  end;
  channel[c].request_seen := group.request;
end;

procedure deliver_ready(c: channel_t);
begin
  if channel[c].state != CHANNEL_INIT_HOLD then
    error "clk_ready change the channel did not expect";
  end;
  channel[c].ready_seen := group.clock_ready;
end;

-- senders

procedure flush_dfi();
begin
  for p: channel_t do
    if dfi_pending(p) then
      deliver_dfi(p);
    end;
  end;
end;

procedure set_group_dfi(start: boolean; frequency: code_t);
begin
  flush_dfi();
  group.start := start;
  group.frequency := frequency;
end;

procedure set_channel_start(c: channel_t; start: boolean);
begin
  if dfi_pending(c) then
    deliver_dfi(c);
  end;
  channel[c].start := start;
end;

procedure set_channel_ack(c: channel_t; level: boolean);
begin
  if group.channel_ack_seen[c] != channel[c].ack then
    deliver_channel_ack(c);
  end;
  channel[c].ack := level;
end;

procedure set_group_request(value: request_t);
begin
  for c: channel_t do
    if channel[c].request_seen != group.request then
      deliver_request(c);
    end;
  end;
  group.request := value;
end;

-- asynchronous crossings

procedure take_level(var wire: level_wire_t);
begin
  wire.seen := !wire.seen;
  wire.flight := wire.flight - 1;
end;

procedure move_source(state: source_state_t);
begin
  if source_ack() != (state = SOURCE_ACK) then
    if clock_ack.flight = DEPTH then
      error "more changes in flight than the model holds";
    end;
    clock_ack.flight := clock_ack.flight + 1;
  end;
  source.state := state;
end;

procedure drive_clock_request();
var value: clock_request_t; newest: clock_request_t;
begin
  undefine value;
  value.request := group.clock_request;
  if group.clock_request then
    value.code := group.clock_code;
  end;
  if clock_request.count = 0 then
    newest := clock_request.seen;
  else
    newest := clock_request.queue[clock_request.count - 1];
  end;
  if value.request != newest.request
     | (value.request & value.code != newest.code) then
    if clock_request.count = DEPTH then
      error "more changes in flight than the model holds";
    end;
    clock_request.queue[clock_request.count] := value;
    clock_request.count := clock_request.count + 1;
  end;
end;

procedure pop_clock_request();
begin
  for i: slot_t do
    if i + 1 < clock_request.count then
      clock_request.queue[i] := clock_request.queue[i + 1];
    end;
  end;
  clock_request.count := clock_request.count - 1;
  undefine clock_request.queue[clock_request.count];
end;

-- group

procedure raise_clock_request(code: code_t);
begin
  check_clock_request();
  group.clock_request := true;
  group.clock_code := code;
  drive_clock_request();
end;

procedure lower_clock_request();
begin
  group.clock_request := false;
  undefine group.clock_code;
  drive_clock_request();
end;

-- a stale acknowledge can be seen while the code in force changes
function sampled_code(): code_t;
begin
  if !CODE_FILTERED & source.state != SOURCE_IDLE & source.state != SOURCE_ACK then
    error "group samples the code in force while it may change";
  end;
  return source.code;
end;

function code_matches(): boolean;
begin
  if POST_RESET_RULE = 0 then
    return true;
  end;
  return sampled_code() = group.clock_code;
end;

procedure end_apply();
begin
  group.state := GROUP_IDLE;
  undefine group.target;
  undefine group.saved_active;
  undefine group.saved_code;
end;

procedure send_load();
begin
  for c: channel_t do
    if channel[c].load then
      error "load sent while the previous one is on its way";
    end;
    channel[c].load := true;
  end;
end;

-- the group acts on the synchronized acknowledge in the cycle it sees it
procedure take_ack(level: boolean);
begin
  switch group.state
  case GROUP_RESET_CLOCK, GROUP_CLOCK_WAIT:
    if !level then
      error "clock acknowledge falls while the group waits for it";
    end;
    if !code_matches() then
      if group.state = GROUP_RESET_CLOCK then
        group.state := GROUP_RESET_RETRY;
      else
        group.state := GROUP_CLOCK_RETRY;
      end;
    elsif group.state = GROUP_RESET_CLOCK then
      group.state := GROUP_RESET_END;
    else
      set_group_dfi(false, group.frequency);
      group.state := GROUP_LOCK;
    end;
    lower_clock_request();
  case GROUP_RESET_RETRY, GROUP_CLOCK_RETRY:
    if level then
      error "clock acknowledge the group did not ask for";
    end;
    if group.state = GROUP_RESET_RETRY then
      raise_clock_request(group.codes[SET_A]);
      group.state := GROUP_RESET_CLOCK;
    else
      raise_clock_request(group.active_code);
      group.state := GROUP_CLOCK_WAIT;
    end;
  case GROUP_RESET_END:
    if level then
      error "clock acknowledge the group did not ask for";
    end;
    check_clock_ready();
    group.clock_ready := true;
    group.state := GROUP_IDLE;
  else
    -- a late answer to a request the group saw answered already
  end;
end;

-- the acknowledge has been low for longer than its synchronizer, so no
-- pulse of an earlier request is still on its way
function ack_quiet(): boolean;
begin
  return group.ack_valid & !clock_ack.seen & (!ACK_QUIET | clock_ack.flight = 0);
end;

-- the quiet time after a reset also lets the source see the request low, so
-- no request from before the reset is left in its synchronizer
function reset_quiet(): boolean;
begin
  return ack_quiet()
    & (!RESET_QUIET | (clock_request.count = 0 & !clock_request.seen.request));
end;

rule "group: post-reset request"
  group.state = GROUP_RESET & POST_RESET_RULE != 1 & reset_quiet()
  & (forall p: channel_t do !dfi_pending(p) end)
==>
begin
  raise_clock_request(group.codes[SET_A]);
  group.state := GROUP_RESET_CLOCK;
end;

rule "group: post-reset compare at low acknowledge"
  group.state = GROUP_RESET & POST_RESET_RULE = 1 & reset_quiet()
  & (forall p: channel_t do !dfi_pending(p) end)
==>
begin
  if source.code = group.codes[SET_A] then
    check_clock_ready();
    group.clock_ready := true;
    group.state := GROUP_IDLE;
  else
    raise_clock_request(group.codes[SET_A]);
    group.state := GROUP_RESET_CLOCK;
  end;
end;

-- software: an apply, or a write of the set that is not active
ruleset s: set_t do
  rule "software: apply"
    group.state = GROUP_IDLE & group.clock_ready
  ==>
  begin
    group.target := s;
    group.saved_active := group.active;
    group.saved_code := group.active_code;
    if group.codes[s] = group.active_code then
      set_group_request(REQUEST_UPDATE);
      group.state := GROUP_UPDATE;
    else
      set_group_request(REQUEST_SWITCH);
      group.state := GROUP_QUIESCE;
    end;
  end;
end;

ruleset k: code_t do
  rule "software: write the code of the other set"
    group.state = GROUP_IDLE & group.codes[1 - group.active] != k
  ==>
  begin
    group.codes[1 - group.active] := k;
  end;
end;

-- update

rule "group: update load"
  group.state = GROUP_UPDATE & all_channel_acks_seen(true)
==>
begin
  group.active := group.target;
  group.active_code := group.codes[group.target];
  send_load();
  group.state := GROUP_UPDATE_LOAD;
end;

-- the load pulse reaches the channels before the request falls
rule "group: update release"
  group.state = GROUP_UPDATE_LOAD & (forall c: channel_t do !channel[c].load end)
==>
begin
  set_group_request(REQUEST_NONE);
  group.state := GROUP_UPDATE_RELEASE;
end;

rule "group: update done"
  group.state = GROUP_UPDATE_RELEASE & all_channel_acks_seen(false)
==>
begin
  check_done();
  end_apply();
end;

-- switch

rule "group: start the DFI handshake"
  group.state = GROUP_QUIESCE & all_channel_acks_seen(true) & all_dfi_settled()
==>
begin
  if !all_complete_seen(true) then
    error "switch starts with a PHY not locked";
  end;
  set_group_dfi(true, group.codes[group.target]);
  group.state := GROUP_ACCEPT;
end;

rule "group: every PHY accepted"
  group.state = GROUP_ACCEPT & all_complete_seen(false)
==>
begin
  group.state := GROUP_LOAD;
end;

rule "group: accept time-out"
  group.state = GROUP_ACCEPT & !all_complete_seen(false)
==>
begin
  group.state := GROUP_REFUSE;
end;

rule "group: refuse, first step"
  group.state = GROUP_REFUSE
==>
begin
  if REFUSE_CODE_FIRST then
    set_group_dfi(true, group.active_code);
  else
    set_group_dfi(false, group.frequency);
  end;
  group.state := GROUP_REFUSE_STEP;
end;

rule "group: refuse, second step"
  group.state = GROUP_REFUSE_STEP
==>
begin
  set_group_dfi(false, group.active_code);
  group.state := GROUP_REFUSE_LOCK;
end;

rule "group: refused, every PHY locked"
  group.state = GROUP_REFUSE_LOCK & all_dfi_settled() & all_complete_seen(true)
==>
begin
  set_group_request(REQUEST_NONE);
  group.state := GROUP_REFUSE_RELEASE;
end;

rule "group: refused"
  group.state = GROUP_REFUSE_RELEASE & all_channel_acks_seen(false)
==>
begin
  if group.active != group.saved_active | group.active_code != group.saved_code then
    error "refused switch changed the active set";
  end;
  check_done();
  end_apply();
end;

rule "group: load"
  group.state = GROUP_LOAD
==>
begin
  for p: channel_t do
    if phy[p].state != PHY_ACCEPTED then
      error "load before every PHY accepted";
    end;
  end;
  group.active := group.target;
  group.active_code := group.codes[group.target];
  send_load();
  group.state := GROUP_CLOCK;
end;

rule "group: clock request"
  group.state = GROUP_CLOCK & ack_quiet()
==>
begin
  raise_clock_request(group.active_code);
  group.state := GROUP_CLOCK_WAIT;
end;

rule "group: every PHY locked"
  group.state = GROUP_LOCK & all_dfi_settled() & all_complete_seen(true)
  & (forall c: channel_t do !channel[c].load end)
==>
begin
  set_group_request(REQUEST_NONE);
  group.state := GROUP_RELEASE;
end;

rule "group: switch done"
  group.state = GROUP_RELEASE & all_channel_acks_seen(false) & !clock_ack.seen
==>
begin
  check_done();
  end_apply();
end;

-- the synchronizer's reset value says nothing until it has sampled the wire
rule "group: synchronizer samples the acknowledge"
  !group.ack_valid & clock_ack.flight = 0
==>
begin
  group.ack_valid := true;
end;

rule "group: synchronized clock acknowledge changes"
  clock_ack.flight > 0
==>
begin
  group.ack_valid := true;
  take_level(clock_ack);
  take_ack(clock_ack.seen);
end;

rule "group: synchronizer misses an acknowledge pulse"
  clock_ack.flight >= 2
==>
begin
  clock_ack.flight := clock_ack.flight - 2;
end;

ruleset c: channel_t do
  rule "group: channel acknowledge changes"
    group.channel_ack_seen[c] != channel[c].ack
  ==>
  begin
    deliver_channel_ack(c);
  end;

  rule "dfi_init_complete changes"
    complete_pending(c)
  ==>
  begin
    deliver_complete(c);
  end;
end;

-- channels

ruleset c: channel_t do
  rule "channel: clk_ready, end the PHY handshake"
    channel[c].state = CHANNEL_INIT_HOLD & channel[c].ready_seen & INIT_START_FALLS_AT_READY
  ==>
  begin
    set_channel_start(c, false);
    channel[c].state := CHANNEL_INIT_LOCK;
  end;

  rule "channel: initialize"
    channel[c].state = CHANNEL_INIT_LOCK & dfi_settled(c) & group.complete_seen[c]
  ==>
  begin
    check_in_use(c);
    channel[c].state := CHANNEL_RUN;
  end;

  rule "channel: clk_ready and dfi_init_complete, initialize"
    channel[c].state = CHANNEL_INIT_HOLD & channel[c].ready_seen & !INIT_START_FALLS_AT_READY
    & group.complete_seen[c]
  ==>
  begin
    set_channel_start(c, false);
    check_in_use(c);
    channel[c].state := CHANNEL_RUN;
  end;

  rule "channel: quiesce and acknowledge"
    channel[c].state = CHANNEL_RUN & channel[c].request_seen != REQUEST_NONE
  ==>
  begin
    set_channel_ack(c, true);
    if channel[c].request_seen = REQUEST_SWITCH then
      channel[c].state := CHANNEL_SELF_REFRESH;
    else
      channel[c].state := CHANNEL_UPDATE;
    end;
  end;

  rule "channel: leave self-refresh or update"
    (channel[c].state = CHANNEL_SELF_REFRESH | channel[c].state = CHANNEL_UPDATE)
    & channel[c].request_seen = REQUEST_NONE
  ==>
  begin
    if channel[c].load then
      error "request falls before the load reached the channel";
    end;
    check_in_use(c);
    set_channel_ack(c, false);
    channel[c].state := CHANNEL_RUN;
  end;

  rule "channel: timing-set request changes"
    channel[c].request_seen != group.request
  ==>
  begin
    deliver_request(c);
  end;

  rule "channel: load"
    channel[c].load
  ==>
  begin
    if channel[c].state != CHANNEL_SELF_REFRESH & channel[c].state != CHANNEL_UPDATE then
      error "load the channel did not expect";
    end;
    channel[c].code := group.active_code;
    channel[c].load := false;
  end;

  rule "channel: clk_ready changes"
    channel[c].ready_seen != group.clock_ready
  ==>
  begin
    deliver_ready(c);
  end;
end;

-- PHYs

ruleset p: channel_t do
  rule "phy: dfi_init_start or dfi_frequency changes"
    dfi_pending(p)
  ==>
  begin
    deliver_dfi(p);
  end;

  -- a PHY that never answers refuses
  rule "phy: accept"
    phy[p].state = PHY_LOCKED & phy[p].start_seen
  ==>
  begin
    move_phy(p, PHY_ACCEPTED);
    undefine phy[p].code;
    if !PHY_CODE_AT_FALL then
      phy[p].target := phy[p].frequency_seen;
    end;
  end;

  rule "phy: locked"
    phy[p].state = PHY_RELOCK
  ==>
  begin
    if !clock_steady_at(phy[p].target) then
      error "PHY relocks for a code other than the clock in force";
    end;
    move_phy(p, PHY_LOCKED);
    phy[p].code := phy[p].target;
    undefine phy[p].target;
  end;

  rule "phy: locked before dfi_init_start fell"
    PHY_EARLY_LOCK & phy[p].state = PHY_ACCEPTED & phy[p].start_seen
  ==>
  begin
    move_phy(p, PHY_LOCKED);
    phy[p].code := phy[p].frequency_seen;
    undefine phy[p].target;
  end;
end;

-- clock source

rule "source: request changes"
  clock_request.count > 0
==>
begin
  clock_request.seen := clock_request.queue[0];
  pop_clock_request();
end;

-- a short low pulse of the request can fall between two samples
rule "source: misses a low pulse of the request"
  clock_request.count >= 2 & !clock_request.queue[0].request
  & clock_request.seen.request
==>
begin
  pop_clock_request();
end;

rule "source: take the request"
  source.state = SOURCE_IDLE & clock_request.seen.request
==>
begin
  if clock_request.seen.code = source.code then
    move_source(SOURCE_ACK);
  else
    source.target := clock_request.seen.code;
    move_source(SOURCE_CHANGE);
  end;
end;

rule "source: change the clock"
  source.state = SOURCE_CHANGE
==>
begin
  for c: channel_t do
    if channel[c].state != CHANNEL_SELF_REFRESH & channel[c].state != CHANNEL_INIT_HOLD then
      error "clock changes while a channel uses the device";
    end;
  end;
  for p: channel_t do
    if phy[p].state != PHY_ACCEPTED then
      if !phy[p].start_seen then
        error "clock changes while a PHY sees dfi_init_start low";
      end;
      if PHY_LOSES_LOCK then
        move_phy(p, PHY_ACCEPTED);
        undefine phy[p].code;
        if PHY_CODE_AT_FALL then
          undefine phy[p].target;
        else
          phy[p].target := phy[p].frequency_seen;
        end;
      end;
    end;
  end;
  source.code := source.target;
  undefine source.target;
  move_source(SOURCE_CHANGED);
end;

rule "source: acknowledge the change"
  source.state = SOURCE_CHANGED
==>
begin
  move_source(SOURCE_ACK);
end;

rule "source: request low, lower the acknowledge"
  source.state = SOURCE_ACK & !clock_request.seen.request
==>
begin
  move_source(SOURCE_IDLE);
end;

-- core reset: group and channels, not the PHYs or the clock source

procedure reset_group_and_channels();
begin
  -- the PHYs see every value that was on the DFI before the reset
  flush_dfi();

  undefine group;
  group.state := GROUP_RESET;
  group.active := SET_A;
  group.active_code := 0;
  for s: set_t do
    group.codes[s] := 0;
  end;
  group.request := REQUEST_NONE;
  group.start := false;
  group.frequency := 0;
  group.clock_request := false;
  group.clock_ready := false;
  group.ack_valid := false;
  clock_ack.seen := false;
  clock_ack.flight := (source_ack() ? 1 : 0);
  for c: channel_t do
    group.channel_ack_seen[c] := false;
    group.complete_seen[c] := false;
  end;

  for c: channel_t do
    channel[c].state := CHANNEL_INIT_HOLD;
    channel[c].start := true;
    channel[c].ack := false;
    channel[c].code := 0;
    channel[c].load := false;
    channel[c].request_seen := REQUEST_NONE;
    channel[c].ready_seen := false;
  end;

  drive_clock_request();
end;

rule "core reset"
  resets_left > 0
==>
begin
  reset_group_and_channels();
  resets_left := resets_left - 1;
end;

-- power-on ends with everything idle at set A
startstate
begin
  undefine phy;
  for p: channel_t do
    phy[p].state := PHY_LOCKED;
    phy[p].code := 0;
    phy[p].start_seen := false;
    phy[p].frequency_seen := 0;
  end;
  undefine source;
  source.state := SOURCE_IDLE;
  source.code := 0;
  undefine clock_request;
  clock_request.seen.request := false;
  clock_request.count := 0;
  undefine group;
  group.start := false;
  group.frequency := 0;
  for c: channel_t do
    channel[c].start := false;
  end;

  reset_group_and_channels();
  group.state := GROUP_IDLE;
  group.clock_ready := true;
  group.ack_valid := true;
  for c: channel_t do
    group.complete_seen[c] := true;
    channel[c].state := CHANNEL_RUN;
    channel[c].start := false;
    channel[c].ready_seen := true;
  end;
  resets_left := RESETS;
end;

-- properties

invariant "channels run at the clock in force"
  forall c: channel_t do
    channel[c].state = CHANNEL_RUN
    -> phy_locked_at(c, channel[c].code) & clock_steady_at(channel[c].code)
  end;

liveness "idle at the active code reachable"
  group.state = GROUP_IDLE & group.clock_ready
  & source.state = SOURCE_IDLE & source.code = group.active_code
  & (forall c: channel_t do
       channel[c].state = CHANNEL_RUN & phy_locked_at(c, group.active_code)
     end);

-- situations the run must reach

cover "switch done"
  group.state = GROUP_IDLE & group.active_code != 0 & source.code = group.active_code;

cover "update of the active set"
  group.state = GROUP_UPDATE_RELEASE;

cover "accept after the time-out"
  group.state = GROUP_REFUSE_LOCK & (exists p: channel_t do phy[p].state = PHY_RELOCK end);

cover "refused switch ends"
  group.state = GROUP_REFUSE_RELEASE;

cover "change from before the reset still running"
  group.state = GROUP_RESET_CLOCK & source.state = SOURCE_CHANGE;

cover "post-reset handshake repeated"
  group.state = GROUP_RESET_RETRY;

cover "switch handshake repeated"
  group.state = GROUP_CLOCK_RETRY;

cover "late acknowledge while idle"
  group.state = GROUP_IDLE & clock_ack.seen;

cover "PHY relocks after a reset"
  channel[0].state = CHANNEL_INIT_LOCK & phy[0].state = PHY_RELOCK;

cover "PHY loses lock at a post-reset clock change"
  (group.state = GROUP_RESET_CLOCK | group.state = GROUP_RESET_RETRY)
  & source.state = SOURCE_CHANGED & channel[0].state = CHANNEL_INIT_HOLD
  & phy[0].state = PHY_ACCEPTED;
