-- Replay protocol between two adapters, message level

const
  SEQ_MOD  : 4;      -- sequence numbers wrap here
  WINDOW   : 2;      -- replay RAM entries, indexed by seq mod WINDOW
  WINDOW_1 : 1;      -- entries that end 1 uses, as it only returns credits
  CHAN_CAP : 1;      -- flits in flight each way
  CR_BUF   : 2;      -- receive buffer, in credit units
  CR_MAX   : 1;      -- largest credit return in one flit

  -- Variants
  CLAMP_READ : true;  -- an ack that passes the read pointer moves it up
  NAKID_ALL  : true;  -- the sender learns the nak id from every good flit
  DATA_BACK  : false; -- end 1 sends messages too, not only credit returns

type
  end_t    : 0..1;
  seq_t    : 0..SEQ_MOD-1;
  dist_t   : 0..SEQ_MOD-1;
  credit_t : 0..CR_BUF;
  ret_t    : 0..CR_MAX;
  fill_t   : 0..CHAN_CAP;
  pos_t    : 0..CHAN_CAP-1;
  kind_t   : enum { K_SEQ, K_UNSEQ };   -- null and time flits look alike here

  flit_t : record
    kind    : kind_t;
    corrupt : boolean;   -- bad CRC in the first half, which holds the header
    bad_tail: boolean;   -- bad CRC in the second half only
    seq     : seq_t;
    lap     : boolean;   -- wrap parity, seen only by the checks
    data    : boolean;   -- carries one message of the credited class
    ret     : ret_t;
    ack     : seq_t;
    nak     : boolean;
    nak_id  : boolean;
  end;

  chan_t : record
    fill : fill_t;
    flit : array [pos_t] of flit_t;
  end;

  entry_t : record
    lap  : boolean;
    data : boolean;
    ret  : ret_t;
  end;

  end_state_t : record
    -- replay unit
    base      : seq_t;     -- oldest unacknowledged
    next      : seq_t;     -- next new sequence number
    next_lap  : boolean;
    read      : seq_t;     -- next flit to send, read != next while replaying
    seen_id   : boolean;   -- remembered nak id
    ram       : array [0..WINDOW-1] of entry_t;
    credit    : credit_t;  -- send credits
    -- rxcheck
    expect     : seq_t;
    expect_lap : boolean;
    nak_out    : boolean;
    nak_id     : boolean;
    -- receive buffer behind rxcheck
    used      : credit_t;
    pending   : credit_t;  -- freed units not yet placed in a flit
  end;

var
  node : array [end_t] of end_state_t;
  chan : array [end_t] of chan_t;   -- chan[e] carries flits sent by end e

function dist(first : seq_t; last : seq_t) : dist_t;
begin
  return (last + SEQ_MOD - first) % SEQ_MOD;
end;

function in_flight(e : end_t) : dist_t;
begin
  return dist(node[e].base, node[e].next);
end;

-- Credit units between the two buffers, for the conservation invariant
function data_unaccepted(e : end_t) : 0..WINDOW;
var n : 0..WINDOW;
var s : seq_t;
begin
  n := 0;
  s := node[1-e].expect;
  while s != node[e].next do
    if node[e].ram[s % WINDOW].data then n := n + 1; endif;
    s := (s + 1) % SEQ_MOD;
  endwhile;
  return n;
end;

function returns_unaccepted(e : end_t) : 0..WINDOW*CR_MAX;
var n : 0..WINDOW*CR_MAX;
var s : seq_t;
begin
  n := 0;
  s := node[1-e].expect;
  while s != node[e].next do
    n := n + node[e].ram[s % WINDOW].ret;
    s := (s + 1) % SEQ_MOD;
  endwhile;
  return n;
end;

procedure push(e : end_t; f : flit_t);
begin
  assert chan[e].fill < CHAN_CAP "push into a full channel";
  chan[e].flit[chan[e].fill] := f;
  chan[e].fill := chan[e].fill + 1;
end;

procedure pop(e : end_t);
begin
  for i : pos_t do
    if i + 1 < chan[e].fill then
      chan[e].flit[i] := chan[e].flit[i + 1];
    endif;
  endfor;
  chan[e].fill := chan[e].fill - 1;
  undefine chan[e].flit[chan[e].fill];
end;

procedure clear_channel(e : end_t);
begin
  chan[e].fill := 0;
  undefine chan[e].flit;
end;

-- Header fill-in of ack, nak and nak id as the flit leaves
procedure stamp(e : end_t; var f : flit_t);
begin
  f.ack    := node[e].expect;
  f.nak    := node[e].nak_out;
  f.nak_id := node[e].nak_id;
  f.corrupt := false;
  f.bad_tail := false;
end;

procedure raise_nak(e : end_t);
begin
  node[e].nak_out := true;
  node[e].nak_id  := !node[e].nak_id;
end;

-- Ack and nak of a good flit, at the local replay unit
procedure take_ack(e : end_t; f : flit_t);
var freed : dist_t;
begin
  if dist(node[e].base, f.ack) > in_flight(e) then
    error "ack outside the replay window";
  endif;
  freed := dist(node[e].base, f.ack);
  for k : 0..WINDOW-1 do
    if k < freed then
      undefine node[e].ram[(node[e].base + k) % WINDOW];
    endif;
  endfor;
  if CLAMP_READ & dist(node[e].base, node[e].read) < freed then
    node[e].read := f.ack;
  endif;
  node[e].base := f.ack;

  if f.nak & f.nak_id != node[e].seen_id then
    node[e].read := f.ack;
  endif;
  if f.nak | NAKID_ALL then
    node[e].seen_id := f.nak_id;
  endif;
end;

procedure accept(e : end_t; f : flit_t);
begin
  if f.lap != node[e].expect_lap then
    error "stale flit accepted after sequence wrap";
  endif;
  if f.data then
    if node[e].used = CR_BUF then
      error "credit overflow: message arrives at a full buffer";
    endif;
    node[e].used := node[e].used + 1;
  endif;
  if node[e].credit + f.ret > CR_BUF then
    error "credit overflow: return above the buffer size";
  endif;
  node[e].credit := node[e].credit + f.ret;
  if node[e].expect = SEQ_MOD - 1 then
    node[e].expect_lap := !node[e].expect_lap;
  endif;
  node[e].expect  := (node[e].expect + 1) % SEQ_MOD;
  node[e].nak_out := false;
end;

startstate "link up"
begin
  for e : end_t do
    node[e].base       := 0;
    node[e].next       := 0;
    node[e].next_lap   := false;
    node[e].read       := 0;
    node[e].seen_id    := false;
    undefine node[e].ram;
    node[e].credit     := 0;
    node[e].expect     := 0;
    node[e].expect_lap := false;
    node[e].nak_out    := false;
    node[e].nak_id     := false;
    node[e].used       := 0;
    node[e].pending    := (e = 1 | DATA_BACK) ? CR_BUF : 0;
    clear_channel(e);
  endfor;
end;

ruleset e : end_t do

  -- New sequenced flit from the packer, with a message, a return or both
  ruleset with_data : boolean do
    rule "send new flit"
      node[e].read = node[e].next
      & in_flight(e) < (e = 0 ? WINDOW : WINDOW_1)
      & chan[e].fill < CHAN_CAP
      & (with_data -> node[e].credit > 0 & (e = 0 | DATA_BACK))
      & (!with_data -> node[e].pending > 0)
    ==>
    var f : flit_t;
    var r : ret_t;
    begin
      r := (node[e].pending > CR_MAX) ? CR_MAX : node[e].pending;
      node[e].pending := node[e].pending - r;
      if with_data then
        node[e].credit := node[e].credit - 1;
      endif;
      node[e].ram[node[e].next % WINDOW].lap  := node[e].next_lap;
      node[e].ram[node[e].next % WINDOW].data := with_data;
      node[e].ram[node[e].next % WINDOW].ret  := r;
      f.kind := K_SEQ;
      f.seq  := node[e].next;
      f.lap  := node[e].next_lap;
      f.data := with_data;
      f.ret  := r;
      stamp(e, f);
      push(e, f);
      if node[e].next = SEQ_MOD - 1 then
        node[e].next_lap := !node[e].next_lap;
      endif;
      node[e].next := (node[e].next + 1) % SEQ_MOD;
      node[e].read := node[e].next;
    endrule;
  endruleset;

  -- Go-back-N: resend the stored flit at the read pointer
  rule "send replayed flit"
    node[e].read != node[e].next & chan[e].fill < CHAN_CAP
  ==>
  var f : flit_t;
  var idx : 0..WINDOW-1;
  begin
    if dist(node[e].base, node[e].read) >= in_flight(e) then
      error "replay reads an entry that has been freed";
    endif;
    idx := node[e].read % WINDOW;
    f.kind := K_SEQ;
    f.seq  := node[e].read;
    f.lap  := node[e].ram[idx].lap;
    f.data := node[e].ram[idx].data;
    f.ret  := node[e].ram[idx].ret;
    stamp(e, f);
    push(e, f);
    node[e].read := (node[e].read + 1) % SEQ_MOD;
  endrule;

  -- Null and time flits carry only ack and nak here, so one rule covers
  -- both. Time flits come from the packer, which is held during a replay.
  rule "send null or time flit"
    chan[e].fill < CHAN_CAP & node[e].read = node[e].next
  ==>
  var f : flit_t;
  begin
    f.kind := K_UNSEQ;
    undefine f.seq;
    undefine f.lap;
    undefine f.data;
    undefine f.ret;
    stamp(e, f);
    push(e, f);
  endrule;

  -- Receive the oldest flit sent by the other end
  ruleset renak : boolean do
    rule "receive flit"
      chan[1-e].fill > 0
      & (renak -> node[e].nak_out)
    ==>
    var f : flit_t;
    var ahead : dist_t;
    begin
      f := chan[1-e].flit[0];
      pop(1-e);
      if f.corrupt then
        if !node[e].nak_out then
          raise_nak(e);
        endif;
      else
        -- the header half is good, so its ack and nak count
        take_ack(e, f);
        if f.bad_tail then
          if !node[e].nak_out then
            raise_nak(e);
          endif;
        elsif f.kind = K_SEQ then
          ahead := dist(node[e].expect, f.seq);
          if ahead = 0 then
            accept(e, f);
          elsif ahead < SEQ_MOD / 2 then
            if ahead >= WINDOW then
              error "flit further ahead than the replay window";
            endif;
            -- renak stands for any rule that names the same flit again
            -- once the sender has gone back and lost it a second time
            if !node[e].nak_out | renak then
              raise_nak(e);
            endif;
          else
            if SEQ_MOD - ahead > WINDOW then
              error "duplicate further behind than the replay window";
            endif;
          endif;
        endif;
      endif;
    endrule;
  endruleset;

  -- Lossy channel: a flit is lost or arrives with a bad CRC
  rule "drop flit"
    chan[e].fill > 0
  ==>
  begin
    pop(e);
  endrule;

  rule "corrupt first half"
    chan[e].fill > 0 & !chan[e].flit[0].corrupt
  ==>
  begin
    undefine chan[e].flit[0];
    chan[e].flit[0].corrupt := true;
    chan[e].flit[0].kind := K_UNSEQ;
  endrule;

  rule "corrupt second half"
    chan[e].fill > 0 & !chan[e].flit[0].corrupt & !chan[e].flit[0].bad_tail
  ==>
  begin
    chan[e].flit[0].bad_tail := true;
    chan[e].flit[0].kind := K_UNSEQ;
    undefine chan[e].flit[0].seq;
    undefine chan[e].flit[0].lap;
    undefine chan[e].flit[0].data;
    undefine chan[e].flit[0].ret;
  endrule;

  rule "replay timeout"
    node[e].base != node[e].next
  ==>
  begin
    node[e].read := node[e].base;
  endrule;

  rule "consumer takes a message"
    node[e].used > 0
  ==>
  begin
    node[e].used    := node[e].used - 1;
    node[e].pending := node[e].pending + 1;
  endrule;

endruleset;

-- Retrain: whatever is on the lanes is lost, the flit layer keeps its state
-- and both senders replay from the oldest unacknowledged flit
rule "retrain"
  chan[0].fill > 0 | chan[1].fill > 0
  | node[0].read != node[0].base | node[1].read != node[1].base
==>
begin
  for e : end_t do
    clear_channel(e);
    node[e].read := node[e].base;
  endfor;
end;

invariant "credits are conserved"
  forall e : end_t do
    (e = 0 | DATA_BACK) ->
    node[e].credit + data_unaccepted(e)
    + node[1-e].used + node[1-e].pending + returns_unaccepted(1-e) = CR_BUF
  endforall;

invariant "receiver never runs ahead of the sender"
  forall e : end_t do
    dist(node[e].base, node[1-e].expect) <= in_flight(e)
  endforall;

-- From every state the link can drain: every flit acknowledged and every
-- credit back at its sender
liveness "link drains"
  node[0].base = node[0].next & node[1].base = node[1].next
  & node[0].credit = CR_BUF & (node[1].credit = CR_BUF | !DATA_BACK);
