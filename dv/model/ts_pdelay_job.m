-- A peer delay unit's jobs against its place in the arithmetic unit, cycle
-- by cycle: one rule is one clock cycle

const
  SerialMod  : 4;       -- ghost job numbers, enough to tell neighbours apart
  MinService : 1;       -- cycles from the take of a job to its answer, at least

type
  Serial : 0..SerialMod-1;
  JobKind : enum {Ratio, Delay};
  JobState : enum {JobIdle, JobRatio, JobDelay};

var
  -- unit, as the RTL keeps it
  enabled : boolean;
  state : JobState;
  job_valid : boolean;
  job_kind : JobKind;
  pending : boolean;         -- a complete exchange waits for its jobs
  ratio_due : boolean;
  stale : boolean;           -- a role change came while the job was out

  window_pairs : boolean;    -- the window holds a pair, all of this role

  -- ghost: which role the operands and the job belong to, and the job's number
  stamps_current : boolean;  -- the copied exchange is of this role
  job_current : boolean;
  job_serial : Serial;

  -- the arithmetic unit's place of this requester
  place_busy : boolean;
  place_serial : Serial;
  place_kind : JobKind;
  place_age : 0..MinService;

startstate "reset"
begin
  enabled := true;
  state := JobIdle;
  job_valid := false;
  job_kind := Ratio;
  pending := false;
  ratio_due := false;
  stale := false;
  window_pairs := false;
  stamps_current := false;
  job_current := false;
  job_serial := 0;
  place_busy := false;
  undefine place_serial;
  undefine place_kind;
  undefine place_age;
end;

-- Inputs of one cycle: an exchange completes, the role or speed changes,
-- and the arithmetic unit answers if it may.
ruleset complete : boolean; restart : boolean; answer : boolean do
  rule "cycle"
    (!answer | place_busy & place_age = MinService)
    & (!complete | enabled & !restart)
  ==>
  var
    answered : boolean;
    use_answer : boolean;
    next_state : JobState;
    next_valid : boolean;
    next_kind : JobKind;
    next_stale : boolean;
    next_serial : Serial;
    next_job_current : boolean;
  begin
    -- arithmetic unit: a job taken is held, unchanged, until its answer
    if place_busy then
      assert job_valid "job withdrawn before its answer";
      assert job_serial = place_serial & job_kind = place_kind
        "job changed before its answer";
    endif;
    answered := job_valid & answer;

    next_state := state;
    next_valid := job_valid;
    next_kind := job_kind;
    next_serial := job_serial;
    next_job_current := job_current;
    next_stale := stale;

    -- stale flag
    if answered then
      next_stale := false;
      next_valid := false;
    endif;
    if (!enabled | restart) & job_valid & !answered then
      next_stale := true;
    endif;

    -- jobs
    switch state
    case JobIdle:
      if !job_valid & pending & enabled & !restart then
        assert stamps_current "job started on operands of an earlier role";
        next_valid := true;
        next_serial := (job_serial + 1) % SerialMod;
        next_job_current := true;
        if ratio_due then
          next_state := JobRatio;
          next_kind := Ratio;
        else
          next_state := JobDelay;
          next_kind := Delay;
        endif;
      endif;
    case JobRatio:
      if answered then
        use_answer := !stale & enabled & !restart;
        if use_answer then
          assert job_current "rate ratio of an earlier role used";
          assert stamps_current "link delay started on an earlier role's exchange";
          -- the link delay job follows in the next cycle, a new job
          next_state := JobDelay;
          next_valid := true;
          next_kind := Delay;
          next_serial := (job_serial + 1) % SerialMod;
        else
          next_state := JobIdle;
        endif;
      endif;
    case JobDelay:
      if answered then
        if !stale & enabled & !restart then
          assert job_current "link delay of an earlier role used";
        endif;
        next_state := JobIdle;
      endif;
    endswitch;

    -- pending exchange, cleared at a restart and when its jobs start
    if !enabled | restart then
      pending := false;
      ratio_due := false;
    elsif complete then
      pending := true;
      ratio_due := window_pairs;
      stamps_current := true;
    elsif state = JobIdle & !job_valid & pending then
      pending := false;
    endif;
    if complete then
      window_pairs := true;
    endif;

    -- a role change leaves the job out and the window empty
    if restart then
      enabled := !enabled;
      stamps_current := false;
      next_job_current := false;
      window_pairs := false;
    endif;

    -- arithmetic unit: take, age and answer. A valid in the cycle after an
    -- answer is a new job.
    if answered then
      place_busy := false;
      undefine place_serial;
      undefine place_kind;
      undefine place_age;
    elsif place_busy then
      if place_age < MinService then
        place_age := place_age + 1;
      endif;
    elsif job_valid then
      place_busy := true;
      place_serial := job_serial;
      place_kind := job_kind;
      place_age := 0;
    endif;

    state := next_state;
    job_valid := next_valid;
    -- the kind of no job is kept at one value
    job_kind := next_kind;
    if !job_valid then
      job_kind := Ratio;
    endif;
    job_serial := next_serial;
    job_current := next_job_current;
    stale := next_stale;
  end;
endruleset;

invariant "the place holds a job only while the unit shows it"
  place_busy -> job_valid;

invariant "a job is shown only in a job state"
  job_valid -> state != JobIdle;

invariant "an idle unit shows no job"
  state = JobIdle -> !job_valid;

liveness "the unit can always go idle with its place empty"
  state = JobIdle & !place_busy & !pending;
