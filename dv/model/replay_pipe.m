-- Replay and rxcheck pipelines, cycle by cycle, shared clock

const
  SEQ_MOD    : 4;     -- sequence numbers wrap here
  WINDOW     : 2;     -- replay RAM entries, indexed by seq mod WINDOW
  FLIT_CYC   : 2;     -- cycles per flit, 2 at 16 lanes and 4 at 8 lanes
  WIRE_AB    : 2;     -- cycles from the choose stage at A to rxcheck at B
  WIRE_BA    : 2;     -- cycles from B's header fill-in to the ack at A
  RX_DEPTH   : 3;     -- rxcheck stages from first beat to accept decision
  RX_READ    : 2;     -- stage that reads the expected number and nak state
  TIMEOUT    : 10;    -- replay timer, cycles without progress

  -- Variants
  NAK_BYPASS : true;  -- the choose stage sees an ack or nak in its own cycle
  CLAMP_READ : true;  -- an ack that passes the read pointer moves it up

type
  seq_t    : 0..SEQ_MOD-1;
  dist_t   : 0..SEQ_MOD-1;
  phase_t  : 0..FLIT_CYC-1;
  timer_t  : 0..TIMEOUT;
  ab_pos_t : 0..WIRE_AB-1;
  ba_pos_t : 0..WIRE_BA-1;
  rx_pos_t : 0..RX_DEPTH-1;

  -- flit from A to B, one entry per flit on its first beat
  data_flit_t : record
    valid   : boolean;
    seq_kind: boolean;   -- sequenced, else null
    seq     : seq_t;
    lap     : boolean;   -- wrap parity, seen only by the checks
    corrupt : boolean;
    -- rxcheck state read at stage RX_READ
    seen_expect : seq_t;
    seen_nak    : boolean;
  end;

  -- header of a flit from B to A, which for A is only ack and nak
  ack_flit_t : record
    valid  : boolean;
    ack    : seq_t;
    nak    : boolean;
    nak_id : boolean;
  end;

var
  -- replay unit at A
  base      : seq_t;
  next      : seq_t;
  next_lap  : boolean;
  read      : seq_t;
  seen_id   : boolean;
  ram       : array [0..WINDOW-1] of boolean;   -- lap of the stored flit
  timer     : timer_t;
  phase_a   : phase_t;
  -- lanes
  wire_ab   : array [ab_pos_t] of data_flit_t;
  wire_ba   : array [ba_pos_t] of ack_flit_t;
  -- rxcheck at B
  rx        : array [rx_pos_t] of data_flit_t;
  expect     : seq_t;
  expect_lap : boolean;
  nak_out    : boolean;
  nak_id     : boolean;
  ahead_seen : boolean;   -- an ahead flit arrived since the nak started
  ahead_last : dist_t;    -- and this was its distance
  phase_b   : phase_t;
  -- any flit damaged so far
  lossy     : boolean;

function dist(first : seq_t; last : seq_t) : dist_t;
begin
  return (last + SEQ_MOD - first) % SEQ_MOD;
end;

procedure start_nak();
begin
  nak_out    := true;
  nak_id     := !nak_id;
  ahead_seen := false;
  undefine ahead_last;
end;

-- Freed entries lose their contents, so a read of one is caught
procedure free_entries(first : seq_t; count : dist_t);
begin
  for k : 0..WINDOW-1 do
    if k < count then
      undefine ram[(first + k) % WINDOW];
    endif;
  endfor;
end;

procedure clear_data(var f : data_flit_t);
begin
  undefine f;
  f.valid := false;
end;

procedure clear_ack(var f : ack_flit_t);
begin
  undefine f;
  f.valid := false;
end;

-- The two dies leave reset in any beat alignment
ruleset skew : phase_t do
startstate "out of reset"
begin
  base := 0;
  next := 0;
  next_lap := false;
  read := 0;
  seen_id := false;
  undefine ram;
  timer := 0;
  phase_a := 0;
  for i : ab_pos_t do clear_data(wire_ab[i]); endfor;
  for i : ba_pos_t do clear_ack(wire_ba[i]); endfor;
  for i : rx_pos_t do clear_data(rx[i]); endfor;
  expect := 0;
  expect_lap := false;
  nak_out := false;
  nak_id := false;
  ahead_seen := false;
  undefine ahead_last;
  phase_b := skew;
  lossy := false;
endstartstate;
endruleset;

ruleset offer : boolean; hit_ab : boolean; hit_ba : boolean do
rule "clock"
  true
==>
var sent     : data_flit_t;
var arriving : data_flit_t;
var reply    : ack_flit_t;
var at_a     : ack_flit_t;
var decide   : data_flit_t;
var ahead    : dist_t;
var old_base : seq_t;
var old_read : seq_t;
var freed    : dist_t;
var replay_started : boolean;
var choose_base : seq_t;
var choose_read : seq_t;
var rewound : boolean;
begin
  -- B: header fill-in from the rxcheck state of the last cycle
  clear_ack(reply);
  if phase_b = 0 then
    reply.valid  := true;
    reply.ack    := expect;
    reply.nak    := nak_out;
    reply.nak_id := nak_id;
  endif;

  -- B: rxcheck reads its state at stage RX_READ
  if rx[RX_READ].valid then
    rx[RX_READ].seen_expect := expect;
    rx[RX_READ].seen_nak    := nak_out;
  endif;

  -- B: accept decision at the last stage
  decide := rx[RX_DEPTH-1];
  if decide.valid then
    if decide.corrupt then
      if !decide.seen_nak then
        start_nak();
      endif;
    elsif decide.seq_kind then
      ahead := dist(decide.seen_expect, decide.seq);
      if ahead = 0 then
        if decide.seq != expect | decide.lap != expect_lap then
          error "flit accepted twice or out of order";
        endif;
        if expect = SEQ_MOD - 1 then expect_lap := !expect_lap; endif;
        expect     := (decide.seen_expect + 1) % SEQ_MOD;
        nak_out    := false;
        ahead_seen := false;
        undefine ahead_last;
      elsif ahead < SEQ_MOD / 2 then
        -- an ahead flit no further than the last one means the sender went
        -- back and lost the wanted flit again
        if !decide.seen_nak | (ahead_seen & ahead <= ahead_last) then
          start_nak();
        endif;
        ahead_seen := true;
        ahead_last := ahead;
      endif;
    endif;
  endif;

  -- B: rxcheck pipeline advances, first beat of a flit enters stage 0
  for i := RX_DEPTH-1 to 1 by -1 do
    rx[i] := rx[i-1];
  endfor;
  arriving := wire_ab[WIRE_AB-1];
  if arriving.valid & hit_ab then
    arriving.corrupt := true;
    undefine arriving.seq;
    undefine arriving.lap;
    undefine arriving.seq_kind;
    lossy := true;
  endif;
  rx[0] := arriving;

  -- A: ack and nak of a good flit from B
  old_base := base;
  old_read := read;
  replay_started := false;
  freed := 0;
  at_a := wire_ba[WIRE_BA-1];
  if at_a.valid & hit_ba then
    lossy := true;
  elsif at_a.valid then
    if dist(old_base, at_a.ack) > dist(old_base, next) then
      error "ack outside the replay window";
    endif;
    freed := dist(old_base, at_a.ack);
    base := at_a.ack;
    if CLAMP_READ & dist(old_base, read) < freed then
      read := at_a.ack;
    endif;
    if at_a.nak & at_a.nak_id != seen_id & at_a.ack != next then
      read := at_a.ack;
      replay_started := true;
    endif;
    seen_id := at_a.nak_id;
  endif;

  if NAK_BYPASS then
    free_entries(old_base, freed);
  endif;

  -- A: replay timer restarts when the oldest flit changes or a replay starts
  if base = next | base != old_base | replay_started then
    timer := 0;
  elsif timer = TIMEOUT - 1 then
    if !lossy then
      error "replay timeout on a link without errors";
    endif;
    read  := base;
    timer := 0;
  else
    timer := timer + 1;
  endif;

  -- A: choose the next flit at each flit boundary. Without the bypass it
  -- works from the pointers of the cycle before, and a rewind made in this
  -- cycle still wins over its own pointer update.
  rewound := read != old_read;
  choose_base := NAK_BYPASS ? base : old_base;
  choose_read := NAK_BYPASS ? read : old_read;
  clear_data(sent);
  if phase_a = 0 then
    sent.valid   := true;
    sent.corrupt := false;
    if choose_read != next then
      if dist(choose_base, choose_read) >= dist(choose_base, next) then
        error "replay reads an entry that has been freed";
      endif;
      sent.seq_kind := true;
      sent.seq      := choose_read;
      sent.lap      := ram[choose_read % WINDOW];
      if NAK_BYPASS | !rewound then
        read := (choose_read + 1) % SEQ_MOD;
      endif;
    elsif offer & dist(choose_base, next) < WINDOW then
      sent.seq_kind := true;
      sent.seq      := next;
      sent.lap      := next_lap;
      ram[next % WINDOW] := next_lap;
      if next = SEQ_MOD - 1 then next_lap := !next_lap; endif;
      next := (next + 1) % SEQ_MOD;
      if NAK_BYPASS | !rewound then
        read := next;
      endif;
    else
      sent.seq_kind := false;
      undefine sent.seq;
      undefine sent.lap;
    endif;
  endif;

  if !NAK_BYPASS then
    free_entries(old_base, freed);
  endif;

  -- lanes
  for i := WIRE_AB-1 to 1 by -1 do
    wire_ab[i] := wire_ab[i-1];
  endfor;
  wire_ab[0] := sent;
  for i := WIRE_BA-1 to 1 by -1 do
    wire_ba[i] := wire_ba[i-1];
  endfor;
  wire_ba[0] := reply;

  phase_a := (phase_a + 1) % FLIT_CYC;
  phase_b := (phase_b + 1) % FLIT_CYC;
endrule;
endruleset;

liveness "every flit is acknowledged"
  base = next;
