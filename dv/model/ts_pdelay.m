-- gPTP peer delay exchange: one initiator and one or two responders on a
-- lossy link, with the frame builders, the transmit taps and their slots

const
  SeqMod      : 4;      -- sequenceId wraps here instead of at 2^16
  NumResp     : 1;      -- 2 adds a responder that answers at once
  LinkDepth   : 2;
  AllowedLost : 1;      -- PD_CTRL.ALLOWED_LOST
  Foreign     : true;   -- responses to another port or from our own clock
  BadCorr     : true;   -- responders may send a correctionField out of range
  RespRoles   : true;   -- the first responder's port changes role too
  Progress    : true;   -- check that exchanges keep completing

type
  Seq : 0..SeqMod-1;
  RespId : 1..NumResp;
  LostCount : 0..AllowedLost+1;
  WindowCount : 0..2;
  Kind : enum {KReq, KResp, KFollowUp};
  RespState : enum {RIdle, RWaitResp, RWaitStamp, RWaitFollowUp};
  Outcome : enum {Used, Ignored, NoMatch, BadCorrection, Multiple};

  -- stamp_seq is a ghost tag: the exchange whose timestamp the body carries
  Msg : record
    kind : Kind;
    seq : Seq;
    source : RespId;
    foreign : boolean;
    bad_corr : boolean;
    stamp_seq : Seq;
  end;

  Link : record
    count : 0..LinkDepth;
    slot : array [0..LinkDepth-1] of Msg;
  end;

  -- a frame between the builder's take and its end on the wire
  Port : record
    busy : boolean;
    frame : Msg;
  end;

  -- an egress stamp between the /T/ and its return
  Pipe : record
    busy : boolean;
    seq : Seq;
  end;

  Request : record
    valid : boolean;
    msg : Msg;
  end;

  Responder : record
    enabled : boolean;
    state : RespState;
    seq : Seq;
    request : Request;
    port : Port;
    pipe : Pipe;
  end;

var
  -- initiator
  enabled : boolean;
  started : boolean;
  open : boolean;
  seq : Seq;
  t1_valid : boolean;
  resp_valid : boolean;
  follow_valid : boolean;
  multiple : boolean;
  responder_id : RespId;
  t1_seq : Seq;
  t2_seq : Seq;
  t3_seq : Seq;
  t3_source : RespId;
  t4_seq : Seq;
  lost : LostCount;
  as_capable : boolean;
  window : WindowCount;
  request : Request;
  port : Port;
  pipe : Pipe;

  responder : array [RespId] of Responder;
  to_resp : array [RespId] of Link;
  to_init : array [RespId] of Link;

  -- the second responder answers at once and follows up later
  second_owed : boolean;
  second_seq : Seq;

  -- ghost: parity of complete exchanges, for the progress check
  done_parity : boolean;

procedure Push(var l : Link; m : Msg);
begin
  assert l.count < LinkDepth "link overflow";
  l.slot[l.count] := m;
  l.count := l.count + 1;
end;

procedure Pop(var l : Link);
begin
  for i : 0..LinkDepth-1 do
    if i + 1 < LinkDepth then
      l.slot[i] := l.slot[i+1];
    endif;
  endfor;
  undefine l.slot[LinkDepth-1];
  l.count := l.count - 1;
end;

procedure NewMsg(var m : Msg; k : Kind; s : Seq);
begin
  undefine m;
  m.kind := k;
  m.seq := s;
  m.foreign := false;
  m.bad_corr := false;
end;

procedure ClearRequest(var r : Request);
begin
  undefine r;
  r.valid := false;
end;

procedure ClearPort(var p : Port);
begin
  undefine p;
  p.busy := false;
end;

procedure ClearPipe(var p : Pipe);
begin
  undefine p;
  p.busy := false;
end;

-- slots follow the unit's state, as in the RTL
function InitSlotOpen(n : Seq) : boolean;
begin
  return open & !t1_valid & seq = n;
end;

function RespSlotOpen(r : RespId; n : Seq) : boolean;
begin
  return (responder[r].state = RWaitResp | responder[r].state = RWaitStamp)
    & responder[r].seq = n;
end;

-- ghost: a sequenceId still alive anywhere. The real 16-bit space outlives
-- every message, so the initiator never reuses one while it is.
function LinkHolds(l : Link; n : Seq) : boolean;
begin
  for i : 0..LinkDepth-1 do
    if i < l.count then
      if l.slot[i].seq = n then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

function SeqAlive(n : Seq) : boolean;
begin
  if (request.valid & request.msg.seq = n) | (port.busy & port.frame.seq = n)
     | (pipe.busy & pipe.seq = n) | (second_owed & second_seq = n) then
    return true;
  endif;
  for r : RespId do
    if LinkHolds(to_resp[r], n) | LinkHolds(to_init[r], n) then
      return true;
    endif;
    if (responder[r].state != RIdle & responder[r].seq = n)
       | (responder[r].request.valid & responder[r].request.msg.seq = n)
       | (responder[r].port.busy & responder[r].port.frame.seq = n)
       | (responder[r].pipe.busy & responder[r].pipe.seq = n) then
      return true;
    endif;
  endfor;
  return false;
end;

procedure ClearExchange();
begin
  open := false;
  t1_valid := false;
  resp_valid := false;
  follow_valid := false;
  multiple := false;
  undefine responder_id;
  undefine t1_seq;
  undefine t2_seq;
  undefine t3_seq;
  undefine t3_source;
  undefine t4_seq;
end;

-- all four times known: checks of the pairing, then the results. The
-- exchange stays matchable until the next one starts.
procedure TryComplete(delay_good : boolean);
begin
  if open & t1_valid & resp_valid & follow_valid & !multiple then
    assert t1_seq = seq & t2_seq = seq & t3_seq = seq & t4_seq = seq
      "exchange mixes timestamps of two sequenceIds";
    assert t3_source = responder_id
      "exchange mixes timestamps of two responders";
    if window < 2 then
      window := window + 1;
    endif;
    lost := 0;
    as_capable := delay_good;
    done_parity := !done_parity;
    open := false;
  endif;
end;

procedure TakeRecord(m : Msg; r : RespId; delay_good : boolean;
                     var outcome : Outcome);
var for_us : boolean;
begin
  outcome := Used;
  for_us := !m.foreign & started & m.seq = seq;
  if !enabled then
    outcome := Ignored;
  elsif m.kind = KResp then
    if !for_us then
      outcome := NoMatch;
    elsif m.bad_corr then
      outcome := BadCorrection;
    elsif resp_valid then
      -- before completion the exchange gives no result and is not lost
      outcome := Multiple;
      as_capable := false;
      multiple := true;
    else
      assert open "response matched to a closed exchange without one";
      resp_valid := true;
      responder_id := r;
      t2_seq := m.stamp_seq;
      t4_seq := m.seq;
      TryComplete(delay_good);
    endif;
  else
    assert m.kind = KFollowUp "Pdelay_Req at the initiator";
    if !for_us | !open | !resp_valid | follow_valid | r != responder_id then
      outcome := NoMatch;
    elsif m.bad_corr then
      outcome := BadCorrection;
    else
      follow_valid := true;
      t3_seq := m.stamp_seq;
      t3_source := r;
      TryComplete(delay_good);
    endif;
  endif;
end;

procedure RespIdle(r : RespId);
begin
  responder[r].state := RIdle;
  undefine responder[r].seq;
  ClearRequest(responder[r].request);
end;

startstate "reset"
begin
  enabled := false;
  started := false;
  seq := SeqMod - 1;
  ClearExchange();
  lost := 0;
  as_capable := false;
  window := 0;
  ClearRequest(request);
  ClearPort(port);
  ClearPipe(pipe);
  for r : RespId do
    responder[r].enabled := true;
    RespIdle(r);
    ClearPort(responder[r].port);
    ClearPipe(responder[r].pipe);
    undefine to_resp[r];
    to_resp[r].count := 0;
    undefine to_init[r];
    to_init[r].count := 0;
  endfor;
  second_owed := false;
  undefine second_seq;
  done_parity := false;
end;

---------------------------------------------------------------- initiator

-- A change of role or speed. A request waiting at the builder is withdrawn.
ruleset now_enabled : boolean do
  rule "initiator role change"
    true
  ==>
  begin
    ClearExchange();
    started := false;
    ClearRequest(request);
    lost := 0;
    as_capable := false;
    window := 0;
    enabled := now_enabled;
  end;
endruleset;

-- The interval's tick. A Pdelay_Req still waiting at the builder is
-- replaced by the new one.
rule "exchange starts"
  enabled & !SeqAlive((seq + 1) % SeqMod)
==>
var m : Msg;
begin
  if open & !multiple then
    assert !(t1_valid & resp_valid & follow_valid) "complete exchange left open";
    -- PD_LOST, and PD_EGRESS_TIMEOUT without t1
    if lost < AllowedLost + 1 then
      lost := lost + 1;
    endif;
    if lost > AllowedLost then
      as_capable := false;
    endif;
  endif;
  seq := (seq + 1) % SeqMod;
  ClearExchange();
  started := true;
  open := true;
  NewMsg(m, KReq, seq);
  request.valid := true;
  request.msg := m;
end;

rule "builder takes Pdelay_Req"
  request.valid & !port.busy
==>
begin
  port.busy := true;
  port.frame := request.msg;
  ClearRequest(request);
end;

-- bit r-1 of lost_mask drops the frame on its way to responder r
ruleset lost_mask : 0..3 do
  rule "Pdelay_Req on the wire"
    port.busy & !pipe.busy & (NumResp = 2 | lost_mask < 2)
  ==>
  begin
    if InitSlotOpen(port.frame.seq) then
      pipe.busy := true;
      pipe.seq := port.frame.seq;
    endif;
    for r : RespId do
      if (r = 1 & lost_mask % 2 = 0 | r = 2 & lost_mask / 2 = 0)
         & to_resp[r].count < LinkDepth then
        Push(to_resp[r], port.frame);
      endif;
    endfor;
    ClearPort(port);
  end;
endruleset;

-- the tap returns a stamp only to a slot still open for its frame
rule "t1 comes back"
  pipe.busy
==>
begin
  if InitSlotOpen(pipe.seq) then
    t1_valid := true;
    t1_seq := pipe.seq;
    TryComplete(true);
  endif;
  ClearPipe(pipe);
end;

ruleset r : RespId; delay_good : boolean do
  rule "record at the initiator"
    to_init[r].count > 0
  ==>
  var
    m : Msg;
    outcome : Outcome;
  begin
    m := to_init[r].slot[0];
    Pop(to_init[r]);
    TakeRecord(m, r, delay_good, outcome);
    if m.bad_corr then
      assert outcome != Used "correctionField out of range used";
    endif;
  end;
endruleset;

-- A response to another port, or from our own clock identity, with the
-- sequenceId of the current exchange, arrives at any time. It must count
-- PD_NO_MATCH and change nothing else.
ruleset r : RespId; k : Kind do
  rule "foreign record"
    Foreign & enabled & started & k != KReq
  ==>
  var
    m : Msg;
    outcome : Outcome;
  begin
    NewMsg(m, k, seq);
    m.source := r;
    m.foreign := true;
    m.stamp_seq := seq;
    TakeRecord(m, r, true, outcome);
    assert outcome = NoMatch "foreign record not counted as no match";
  end;
endruleset;

---------------------------------------------------------------- responders

ruleset r : RespId do
  -- a newer Pdelay_Req replaces the response in progress and any request
  -- still waiting at the builder
  rule "Pdelay_Req at the responder"
    r = 1 & to_resp[r].count > 0
  ==>
  var
    n : Seq;
    m : Msg;
  begin
    n := to_resp[r].slot[0].seq;
    Pop(to_resp[r]);
    if responder[r].enabled then
      responder[r].state := RWaitResp;
      responder[r].seq := n;
      NewMsg(m, KResp, n);
      m.source := r;
      m.stamp_seq := n;
      responder[r].request.valid := true;
      responder[r].request.msg := m;
    endif;
  end;

  rule "builder takes a responder message"
    responder[r].request.valid & !responder[r].port.busy
  ==>
  begin
    responder[r].port.busy := true;
    responder[r].port.frame := responder[r].request.msg;
    ClearRequest(responder[r].request);
    if responder[r].state = RWaitResp then
      responder[r].state := RWaitStamp;
    else
      assert responder[r].state = RWaitFollowUp "message taken in no request state";
      RespIdle(r);
    endif;
  end;

  ruleset lose : boolean; bad : boolean do
    rule "responder frame on the wire"
      responder[r].port.busy & !responder[r].pipe.busy & (BadCorr | !bad)
    ==>
    var m : Msg;
    begin
      m := responder[r].port.frame;
      if m.kind = KResp & RespSlotOpen(r, m.seq) then
        responder[r].pipe.busy := true;
        responder[r].pipe.seq := m.seq;
      endif;
      m.bad_corr := bad;
      if !lose & to_init[r].count < LinkDepth then
        Push(to_init[r], m);
      endif;
      ClearPort(responder[r].port);
    end;
  endruleset;

  rule "t3 comes back"
    responder[r].pipe.busy
  ==>
  var m : Msg;
  begin
    if RespSlotOpen(r, responder[r].pipe.seq) then
      assert responder[r].state = RWaitStamp "t3 before the builder took the response";
      NewMsg(m, KFollowUp, responder[r].seq);
      m.source := r;
      m.stamp_seq := responder[r].pipe.seq;
      responder[r].request.valid := true;
      responder[r].request.msg := m;
      responder[r].state := RWaitFollowUp;
    endif;
    ClearPipe(responder[r].pipe);
  end;

  rule "responder egress time-out"
    responder[r].state = RWaitStamp
  ==>
  begin
    RespIdle(r);
  end;

  rule "responder role change"
    RespRoles & r = 1
  ==>
  begin
    responder[r].enabled := !responder[r].enabled;
    RespIdle(r);
  end;
endruleset;

-- The second responder keeps the order of its answers and may lose any.
ruleset lose : boolean do
  rule "second responder answers"
    NumResp = 2 & to_resp[NumResp].count > 0
  ==>
  var m : Msg;
  begin
    second_seq := to_resp[NumResp].slot[0].seq;
    second_owed := true;
    Pop(to_resp[NumResp]);
    NewMsg(m, KResp, second_seq);
    m.source := NumResp;
    m.stamp_seq := second_seq;
    if !lose & to_init[NumResp].count < LinkDepth then
      Push(to_init[NumResp], m);
    endif;
  end;

  rule "second responder follows up"
    NumResp = 2 & second_owed
  ==>
  var m : Msg;
  begin
    NewMsg(m, KFollowUp, second_seq);
    m.source := NumResp;
    m.stamp_seq := second_seq;
    if !lose & to_init[NumResp].count < LinkDepth then
      Push(to_init[NumResp], m);
    endif;
    second_owed := false;
    undefine second_seq;
  end;
endruleset;

---------------------------------------------------------------- checks

invariant "asCapable needs an enabled port within its lost count"
  as_capable -> enabled & lost <= AllowedLost;

invariant "a disabled initiator holds nothing"
  !enabled -> window = 0 & !started & !open & !as_capable & !request.valid;

invariant "a Pdelay_Req waits at the builder only for the open exchange"
  request.valid -> open & request.msg.seq = seq;

invariant "an exchange closes only when complete"
  started & !open -> t1_valid & resp_valid & follow_valid;

invariant "a responder message waits only in a request state"
  forall r : RespId do
    responder[r].request.valid ->
      (responder[r].state = RWaitResp & responder[r].request.msg.kind = KResp)
      | (responder[r].state = RWaitFollowUp
         & responder[r].request.msg.kind = KFollowUp)
  end;

liveness "an exchange can always complete (even parity)"
  !Progress | done_parity;

liveness "an exchange can always complete (odd parity)"
  !Progress | !done_parity;
