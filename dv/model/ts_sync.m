-- gPTP Sync and Follow_Up at a Slave port: an upstream master on a lossy
-- link, the Sync unit's pairing and receipt time-outs, its job in the shared
-- arithmetic unit, and role changes of the port

const
  SeqMod      : 4;      -- sequenceId wraps here instead of at 2^16
  InstMod     : 8;      -- ghost numbering of Syncs, wider than any live span
  LinkDepth   : 2;
  FuLag       : 1;      -- intervals the upstream may take to send a Follow_Up
  MaxTransit  : 1;      -- intervals a frame may spend on the link
  FuTimeout   : 1;      -- Follow_Up receipt time-out, intervals after the Sync
  SyncTimeout : 3;      -- Sync receipt time-out, intervals without a used result
  TwoSources  : true;   -- the upstream port identity may change
  Roles       : true;   -- the port may leave the Slave role and come back
  JobErrors   : true;   -- the arithmetic unit may answer with its error flag
  CheckSource : true;   -- a Follow_Up must match the Sync's sourcePortIdentity

type
  Seq : 0..SeqMod-1;
  Inst : 0..InstMod-1;
  Src : 0..1;
  Age : 0..3;
  Kind : enum {KSync, KFollowUp};

  -- inst and old are ghosts: the Sync a message belongs to, and whether a
  -- Sync or its result came before the latest role change
  Msg : record
    kind : Kind;
    seq : Seq;
    src : Src;
    inst : Inst;
    age : Age;
  end;

  Link : record
    count : 0..LinkDepth;
    slot : array [0..LinkDepth-1] of Msg;
  end;

  -- a Follow_Up the upstream still owes
  Owed : record
    seq : Seq;
    src : Src;
    inst : Inst;
    age : Age;
  end;

  Pending : record
    valid : boolean;
    seq : Seq;
    src : Src;
    inst : Inst;
    age : Age;
    old : boolean;
  end;

  Pair : record
    valid : boolean;
    old : boolean;
  end;

  Job : record
    busy : boolean;
    stale : boolean;
    old : boolean;
  end;

var
  -- upstream master
  up_src : Src;
  up_seq : array [Src] of Seq;
  up_inst : Inst;
  up_sent : boolean;            -- a Sync went out in this interval
  owed_count : 0..FuLag+1;
  owed : array [0..FuLag] of Owed;
  link : Link;

  -- Sync unit at the Slave port
  slave : boolean;
  sync : Pending;               -- Sync waiting for its Follow_Up
  ready : Pair;                 -- paired, waiting for the arithmetic unit
  job : Job;                    -- Sync receipt job in the arithmetic unit
  since_use : 0..SyncTimeout;
  holdover : boolean;

  -- ghosts
  newest_valid : boolean;       -- newest Sync received as Slave, while it waits
  newest_inst : Inst;
  use_parity : boolean;         -- flips at every result the servo takes

---------------------------------------------------------------- helpers

procedure ClearSync();
begin
  sync.valid := false;
  undefine sync.seq;
  undefine sync.src;
  undefine sync.inst;
  undefine sync.age;
  undefine sync.old;
  newest_valid := false;
  undefine newest_inst;
end;

procedure ClearReady();
begin
  ready.valid := false;
  undefine ready.old;
end;

procedure ClearJob();
begin
  job.busy := false;
  undefine job.stale;
  undefine job.old;
end;

procedure Push(m : Msg);
begin
  -- a full link loses the frame
  if link.count < LinkDepth then
    link.slot[link.count] := m;
    link.count := link.count + 1;
  endif;
end;

procedure Remove(i : 0..LinkDepth-1);
begin
  for j : 0..LinkDepth-2 do
    if j >= i then
      link.slot[j] := link.slot[j+1];
    endif;
  endfor;
  undefine link.slot[LinkDepth-1];
  link.count := link.count - 1;
end;

procedure PopOwed();
begin
  for j : 0..FuLag-1 do
    owed[j] := owed[j+1];
  endfor;
  undefine owed[FuLag];
  owed_count := owed_count - 1;
end;

function Matches(m : Msg) : boolean;
begin
  return sync.valid & m.seq = sync.seq & (!CheckSource | m.src = sync.src);
end;

-- a record released by the receive tap to the Sync unit
procedure Receive(m : Msg);
begin
  if slave & m.kind = KSync then
    newest_valid := true;
    newest_inst := m.inst;
  endif;

  if slave then
    if m.kind = KSync then
      -- a newer Sync abandons the one waiting
      sync.valid := true;
      sync.seq := m.seq;
      sync.src := m.src;
      sync.inst := m.inst;
      sync.age := 0;
      sync.old := false;
    elsif Matches(m) then
      assert m.inst = sync.inst "Follow_Up paired with another Sync";
      assert newest_valid & newest_inst = sync.inst
        "Follow_Up paired with a Sync older than the newest";
      assert !sync.old "Follow_Up paired with a Sync from before a role change";
      -- a newer pair replaces one still waiting for the arithmetic unit
      ready.valid := true;
      ready.old := sync.old;
      ClearSync();
    endif;
    -- any other Follow_Up is dropped and counted
  endif;
end;

---------------------------------------------------------------- start

startstate "reset"
begin
  up_src := 0;
  for s : Src do
    up_seq[s] := 0;
  endfor;
  up_inst := 0;
  up_sent := false;
  owed_count := 0;
  undefine owed;
  link.count := 0;
  undefine link.slot;

  slave := true;
  ClearSync();
  ClearReady();
  ClearJob();
  since_use := 0;
  holdover := true;

  newest_valid := false;
  undefine newest_inst;
  use_parity := false;
end;

---------------------------------------------------------------- upstream

rule "upstream sends Sync"
  !up_sent & owed_count <= FuLag
==>
var m : Msg;
begin
  m.kind := KSync;
  m.seq := up_seq[up_src];
  m.src := up_src;
  m.inst := up_inst;
  m.age := 0;
  Push(m);
  owed[owed_count].seq := m.seq;
  owed[owed_count].src := m.src;
  owed[owed_count].inst := m.inst;
  owed[owed_count].age := 0;
  owed_count := owed_count + 1;
  up_seq[up_src] := (up_seq[up_src] + 1) % SeqMod;
  up_inst := (up_inst + 1) % InstMod;
  up_sent := true;
end;

rule "upstream sends the oldest Follow_Up"
  owed_count > 0
==>
var m : Msg;
begin
  m.kind := KFollowUp;
  m.seq := owed[0].seq;
  m.src := owed[0].src;
  m.inst := owed[0].inst;
  m.age := 0;
  Push(m);
  PopOwed();
end;

rule "upstream loses its egress timestamp and sends no Follow_Up"
  owed_count > 0
==>
begin
  PopOwed();
end;

rule "upstream port identity changes"
  TwoSources
==>
begin
  up_src := 1 - up_src;
end;

---------------------------------------------------------------- link

rule "link delivers"
  link.count > 0
==>
var m : Msg;
begin
  m := link.slot[0];
  Remove(0);
  Receive(m);
end;

ruleset i : 0..LinkDepth-1 do
  rule "link loses a frame"
    i < link.count
  ==>
  begin
    Remove(i);
  end;
endruleset;

---------------------------------------------------------------- Sync unit

rule "Sync receipt job starts"
  ready.valid & !job.busy
==>
begin
  job.busy := true;
  job.stale := false;
  job.old := ready.old;
  ClearReady();
end;

ruleset error_flag : boolean do
  rule "arithmetic unit answers"
    job.busy & (JobErrors | !error_flag)
  ==>
  begin
    if !job.stale & !error_flag then
      assert slave "result used outside the Slave role";
      assert !job.old "result of a Sync from before a role change used";
      since_use := 0;
      holdover := false;
      use_parity := !use_parity;
    endif;
    ClearJob();
  end;
endruleset;

-- the port leaves the Slave role or comes back. A job in flight cannot be
-- withdrawn, so its answer is dropped when it comes.
rule "role change"
  Roles
==>
begin
  slave := !slave;
  if sync.valid then
    sync.old := true;
  endif;
  if ready.valid then
    ready.old := true;
  endif;
  if job.busy then
    job.old := true;
  endif;

  ClearSync();
  ClearReady();
  if job.busy then
    job.stale := true;
  endif;
  since_use := 0;
  holdover := true;
end;

---------------------------------------------------------------- time

-- the end of a sync interval. Every deadline that falls here has been met:
-- the upstream's Follow_Up, the link's transit and the arithmetic job.
rule "interval tick"
  (owed_count = 0 | owed[0].age < FuLag)
  & forall i : 0..LinkDepth-1 do
      i >= link.count | link.slot[i].age < MaxTransit
    end
  & !job.busy
==>
begin
  for j : 0..FuLag do
    if j < owed_count then
      owed[j].age := owed[j].age + 1;
    endif;
  endfor;
  for i : 0..LinkDepth-1 do
    if i < link.count then
      link.slot[i].age := link.slot[i].age + 1;
    endif;
  endfor;
  up_sent := false;

  -- Follow_Up receipt time-out
  if sync.valid then
    if sync.age = FuTimeout then
      ClearSync();
    else
      sync.age := sync.age + 1;
    endif;
  endif;

  -- Sync receipt time-out
  if slave then
    if since_use = SyncTimeout - 1 then
      holdover := true;
    endif;
    if since_use < SyncTimeout then
      since_use := since_use + 1;
    endif;
  endif;
end;

---------------------------------------------------------------- checks

invariant "nothing waits outside the Slave role"
  !slave -> !sync.valid & !ready.valid;

invariant "a job in flight outside the Slave role is stale"
  !slave & job.busy -> job.stale;

invariant "the waiting Sync is the newest received"
  sync.valid -> newest_valid & newest_inst = sync.inst;

invariant "holdover after a Sync receipt time-out"
  slave & since_use = SyncTimeout -> holdover;

invariant "holdover outside the Slave role"
  !slave -> holdover;

liveness "the servo can always take another result (even parity)"
  use_parity;

liveness "the servo can always take another result (odd parity)"
  !use_parity;

liveness "the Sync unit can always drain"
  !sync.valid & !ready.valid & !job.busy;
