const
  NUM_WRAP      : 2;
  RUN_SLOTS     : 8;   -- slots issued by one run
  FABRIC_STAGES : 1;   -- root register to wrapper input
  WRAP_STAGES   : 1;   -- wrapper input to fail flag and FIFO push
  RETURN_STAGES : 2;   -- fail flags and hold requests back to the root
  POP_STAGES    : 1 + FABRIC_STAGES;   -- pop register and pop fan-out to the wrapper FIFO
  DATA_STAGES   : 1 + FABRIC_STAGES;   -- wrapper record register and record OR tree
  WINDOW        : 1 + RETURN_STAGES + 1 + FABRIC_STAGES + WRAP_STAGES;
  FIFO_SPARE    : 1;   -- entries beyond the window; the RTL adds the push-to-pop latency
  FIFO_DEPTH    : WINDOW + FIFO_SPARE;
  VEC_DEPTH     : WINDOW + FIFO_SPARE;
  LOG_SIZE      : 2;
  STOP_MAX      : 2;
  OVERFLOW_MAX  : 3;   -- saturating overflow counter
  STALL_MAX     : WINDOW + 2;   -- busy cycles without issue or consumption

type
  wrap_t     : 0 .. NUM_WRAP - 1;
  slot_t     : 0 .. RUN_SLOTS - 1;
  issue_t    : 0 .. RUN_SLOTS;
  pattern_t  : 0 .. (1 << NUM_WRAP) - 1;   -- fail bits of every wrapper for one slot
  vec_t      : array [wrap_t] of boolean;
  flags_t    : record tag : slot_t; vec : vec_t; end;
  fifo_t     : record
                 count : 0 .. FIFO_DEPTH;
                 entry : array [0 .. FIFO_DEPTH - 1] of slot_t;
               end;
  vec_fifo_t : record
                 count : 0 .. VEC_DEPTH;
                 entry : array [0 .. VEC_DEPTH - 1] of flags_t;
               end;
  pop_t      : record tag : slot_t; take : vec_t; log : boolean; end;
  record_t   : record tag : slot_t; inst : wrap_t; end;
  phase_t    : enum { IDLE, RUN, ABORTING };
  mode_t     : enum { COUNT_MODE, STOP_MODE };

var
  -- run control and status
  phase      : phase_t;
  mode       : mode_t;
  stop_n     : 1 .. STOP_MAX;
  done       : boolean;
  aborted    : boolean;
  stopped    : boolean;

  -- sequencer, fabric, wrappers, return tree
  next_slot  : issue_t;
  root       : slot_t;
  fabric     : array [0 .. FABRIC_STAGES - 1] of slot_t;
  wrap       : array [0 .. WRAP_STAGES - 1] of slot_t;
  flags      : array [0 .. RETURN_STAGES - 1] of flags_t;
  wrap_hold  : array [wrap_t] of boolean;   -- registered hold request of each wrapper
  hold_ret   : array [0 .. RETURN_STAGES - 2] of boolean;   -- hold tree below the root
  coll_hold  : boolean;   -- registered collector hold
  root_hold  : boolean;   -- fabric root hold register, seen by the sequencer
  fail_fifo  : array [wrap_t] of fifo_t;

  -- collector and log
  vec_fifo   : vec_fifo_t;
  pop_pipe   : array [0 .. POP_STAGES - 1] of pop_t;
  data_pipe  : array [0 .. DATA_STAGES - 1] of record_t;
  log_count  : 0 .. LOG_SIZE;   -- records requested from the wrapper FIFOs
  log_written: 0 .. LOG_SIZE;   -- records in the log
  overflow   : 0 .. OVERFLOW_MAX;

  -- checker state
  last_rec   : record_t;
  stall      : 0 .. STALL_MAX;

-- HELPERS

function fail_bit(pattern : pattern_t; i : wrap_t) : boolean;
begin
  return ((pattern >> i) & 1) = 1;
end;

function any_bit(v : vec_t) : boolean;
begin
  for i : wrap_t do
    if v[i] then return true; endif;
  endfor;
  return false;
end;

function slots_empty() : boolean;
begin
  if !isundefined(root) then return false; endif;
  for k : 0 .. FABRIC_STAGES - 1 do
    if !isundefined(fabric[k]) then return false; endif;
  endfor;
  for k : 0 .. WRAP_STAGES - 1 do
    if !isundefined(wrap[k]) then return false; endif;
  endfor;
  for k : 0 .. RETURN_STAGES - 1 do
    if !isundefined(flags[k].tag) then return false; endif;
  endfor;
  return true;
end;

function reads_empty() : boolean;
begin
  for k : 0 .. POP_STAGES - 1 do
    if !isundefined(pop_pipe[k].tag) then return false; endif;
  endfor;
  for k : 0 .. DATA_STAGES - 1 do
    if !isundefined(data_pipe[k].tag) then return false; endif;
  endfor;
  return true;
end;

function capture_empty() : boolean;
begin
  if vec_fifo.count != 0 then return false; endif;
  for i : wrap_t do
    if fail_fifo[i].count != 0 then return false; endif;
  endfor;
  return reads_empty();
end;

function stop_hold() : boolean;
begin
  if phase != RUN then return false; endif;
  if mode != STOP_MODE then return false; endif;
  return log_count = stop_n;
end;

function record_after(a : record_t; b : record_t) : boolean;
begin
  if a.tag != b.tag then return a.tag > b.tag; endif;
  return a.inst > b.inst;
end;

function slots_consecutive() : boolean;
var
  seen : boolean;
  prev : slot_t;
  v    : slot_t;
begin
  seen := false;
  for k : 0 .. FABRIC_STAGES + WRAP_STAGES + RETURN_STAGES do
    undefine v;
    if k = 0 then
      if !isundefined(root) then v := root; endif;
    elsif k <= FABRIC_STAGES then
      if !isundefined(fabric[k - 1]) then v := fabric[k - 1]; endif;
    elsif k <= FABRIC_STAGES + WRAP_STAGES then
      if !isundefined(wrap[k - 1 - FABRIC_STAGES]) then v := wrap[k - 1 - FABRIC_STAGES]; endif;
    else
      if !isundefined(flags[k - 1 - FABRIC_STAGES - WRAP_STAGES].tag) then
        v := flags[k - 1 - FABRIC_STAGES - WRAP_STAGES].tag;
      endif;
    endif;
    if !isundefined(v) then
      if seen then
        if v + 1 != prev then return false; endif;
      else
        if v + 1 != next_slot then return false; endif;
        seen := true;
      endif;
      prev := v;
    endif;
  endfor;
  return true;
end;

function pending_bits(i : wrap_t) : 0 .. FIFO_DEPTH + VEC_DEPTH + RETURN_STAGES + POP_STAGES;
var
  n : 0 .. FIFO_DEPTH + VEC_DEPTH + RETURN_STAGES + POP_STAGES;
begin
  n := 0;
  for k : 0 .. RETURN_STAGES - 1 do
    if !isundefined(flags[k].tag) then
      if flags[k].vec[i] then n := n + 1; endif;
    endif;
  endfor;
  for k : 0 .. VEC_DEPTH - 1 do
    if k < vec_fifo.count then
      if vec_fifo.entry[k].vec[i] then n := n + 1; endif;
    endif;
  endfor;
  for k : 0 .. POP_STAGES - 1 do
    if !isundefined(pop_pipe[k].tag) then
      if pop_pipe[k].take[i] then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

procedure copy_slot(src : slot_t; var dst : slot_t);
begin
  if isundefined(src) then
    undefine dst;
  else
    dst := src;
  endif;
end;

procedure fifo_pop(i : wrap_t);
begin
  for k : 0 .. FIFO_DEPTH - 2 do
    if isundefined(fail_fifo[i].entry[k + 1]) then
      undefine fail_fifo[i].entry[k];
    else
      fail_fifo[i].entry[k] := fail_fifo[i].entry[k + 1];
    endif;
  endfor;
  undefine fail_fifo[i].entry[FIFO_DEPTH - 1];
  fail_fifo[i].count := fail_fifo[i].count - 1;
end;

procedure vec_fifo_pop();
begin
  for k : 0 .. VEC_DEPTH - 2 do
    if isundefined(vec_fifo.entry[k + 1].tag) then
      undefine vec_fifo.entry[k];
    else
      vec_fifo.entry[k] := vec_fifo.entry[k + 1];
    endif;
  endfor;
  undefine vec_fifo.entry[VEC_DEPTH - 1];
  vec_fifo.count := vec_fifo.count - 1;
end;

procedure end_run(was_aborted : boolean);
begin
  phase := IDLE;
  done := true;
  aborted := was_aborted;
  stopped := false;
  next_slot := 0;
  undefine mode;
  undefine stop_n;
  undefine last_rec;
  stall := 0;
end;

procedure reset_all();
begin
  phase := IDLE;
  undefine mode;
  undefine stop_n;
  done := false;
  aborted := false;
  stopped := false;
  next_slot := 0;
  undefine root;
  undefine fabric;
  undefine wrap;
  undefine flags;
  for i : wrap_t do
    wrap_hold[i] := false;
  endfor;
  for k : 0 .. RETURN_STAGES - 2 do
    hold_ret[k] := false;
  endfor;
  coll_hold := false;
  root_hold := false;
  for i : wrap_t do
    fail_fifo[i].count := 0;
    undefine fail_fifo[i].entry;
  endfor;
  vec_fifo.count := 0;
  undefine vec_fifo.entry;
  undefine pop_pipe;
  undefine data_pipe;
  log_count := 0;
  log_written := 0;
  overflow := 0;
  undefine last_rec;
  stall := 0;
end;

startstate "core reset released"
  reset_all();
end;

-- CORE CLOCK

ruleset pattern : pattern_t do
rule "clock"
  phase != IDLE & (pattern = 0 | !isundefined(wrap[WRAP_STAGES - 1]))
==>
var
  wrap_hold_nxt : array [wrap_t] of boolean;
  tree_hold   : boolean;
  vec_level   : 0 .. VEC_DEPTH + 1;
  halted      : boolean;
  progress    : boolean;
  head        : flags_t;
  lowest      : wrap_t;
  found       : boolean;
  counted     : 0 .. NUM_WRAP;
  root_nxt    : slot_t;
  flags_nxt   : flags_t;
  pop_nxt     : pop_t;
  data_nxt    : record_t;
  arriving    : pop_t;
  written     : record_t;
  returned    : flags_t;
  popping     : boolean;
  bypass      : boolean;
begin
  undefine root_nxt;
  undefine flags_nxt;
  undefine pop_nxt;
  undefine data_nxt;
  progress := false;
  halted := stop_hold();

  -- run end and stop status
  if phase = RUN & next_slot = RUN_SLOTS & slots_empty() & capture_empty() & !halted then
    end_run(false);
  elsif phase = ABORTING & slots_empty() & capture_empty() then
    end_run(true);
  else
    if halted & root_hold & slots_empty() & reads_empty() then
      stopped := true;
    endif;

    -- hold sources, registered: each wrapper from its level after this
    -- cycle's pop, the collector from its vector count with the arriving vector
    for i : wrap_t do
      popping := false;
      if !isundefined(pop_pipe[POP_STAGES - 1].tag) then
        popping := pop_pipe[POP_STAGES - 1].take[i];
      endif;
      if popping then
        wrap_hold_nxt[i] := fail_fifo[i].count - 1 >= FIFO_DEPTH - WINDOW;
      else
        wrap_hold_nxt[i] := fail_fifo[i].count >= FIFO_DEPTH - WINDOW;
      endif;
    endfor;
    vec_level := vec_fifo.count;
    if !isundefined(flags[RETURN_STAGES - 1].tag) then
      if any_bit(flags[RETURN_STAGES - 1].vec) then vec_level := vec_level + 1; endif;
    endif;
    tree_hold := false;
    for i : wrap_t do
      if wrap_hold[i] then tree_hold := true; endif;
    endfor;

    -- log write
    if !isundefined(data_pipe[DATA_STAGES - 1].tag) then
      written := data_pipe[DATA_STAGES - 1];
      if !isundefined(last_rec.tag) then
        assert record_after(written, last_rec) "log order is not slot then instance order";
      endif;
      last_rec := written;
      assert log_written < LOG_SIZE "log write past the last record";
      log_written := log_written + 1;
    endif;

    -- wrapper FIFO pops requested by the collector
    if !isundefined(pop_pipe[POP_STAGES - 1].tag) then
      arriving := pop_pipe[POP_STAGES - 1];
      for i : wrap_t do
        if arriving.take[i] then
          assert fail_fifo[i].count > 0 "pop of an empty fail FIFO";
          assert fail_fifo[i].entry[0] = arriving.tag "FIFO head belongs to another slot";
          if arriving.log then
            data_nxt.tag := fail_fifo[i].entry[0];
            data_nxt.inst := i;
          endif;
          fifo_pop(i);
        endif;
      endfor;
    endif;

    -- collector, one decision per cycle on the oldest pending vector; with the
    -- vector FIFO empty the returning vector is put at the head first and
    -- counts as not pushed if the decision takes all of it
    bypass := false;
    if vec_fifo.count = 0 & !isundefined(flags[RETURN_STAGES - 1].tag) then
      if any_bit(flags[RETURN_STAGES - 1].vec) then
        vec_fifo.entry[0] := flags[RETURN_STAGES - 1];
        vec_fifo.count := 1;
        bypass := true;
      endif;
    endif;
    if vec_fifo.count > 0 & (phase = ABORTING | !halted) then
      head := vec_fifo.entry[0];
      pop_nxt.tag := head.tag;
      progress := true;
      if phase = ABORTING then
        pop_nxt.take := head.vec;
        pop_nxt.log := false;
        vec_fifo_pop();
      elsif log_count < LOG_SIZE then
        found := false;
        for i : wrap_t do
          if head.vec[i] & !found then
            lowest := i;
            found := true;
          endif;
        endfor;
        assert found "empty vector in the vector FIFO";
        for i : wrap_t do
          pop_nxt.take[i] := (i = lowest);
        endfor;
        pop_nxt.log := true;
        log_count := log_count + 1;
        vec_fifo.entry[0].vec[lowest] := false;
        if !any_bit(vec_fifo.entry[0].vec) then
          vec_fifo_pop();
        endif;
      else
        assert mode = COUNT_MODE "log full in stop mode";
        counted := 0;
        for i : wrap_t do
          if head.vec[i] then counted := counted + 1; endif;
        endfor;
        pop_nxt.take := head.vec;
        pop_nxt.log := false;
        if overflow + counted > OVERFLOW_MAX then
          overflow := OVERFLOW_MAX;
        else
          overflow := overflow + counted;
        endif;
        vec_fifo_pop();
      endif;
    endif;

    -- compare stage, fail FIFO push
    if !isundefined(wrap[WRAP_STAGES - 1]) then
      flags_nxt.tag := wrap[WRAP_STAGES - 1];
      for i : wrap_t do
        flags_nxt.vec[i] := fail_bit(pattern, i);
        if fail_bit(pattern, i) then
          assert fail_fifo[i].count < FIFO_DEPTH "fail FIFO overflow";
          fail_fifo[i].entry[fail_fifo[i].count] := wrap[WRAP_STAGES - 1];
          fail_fifo[i].count := fail_fifo[i].count + 1;
        endif;
      endfor;
    endif;

    -- vector FIFO push of non-zero vectors
    if !bypass & !isundefined(flags[RETURN_STAGES - 1].tag) then
      returned := flags[RETURN_STAGES - 1];
      if any_bit(returned.vec) then
        assert vec_fifo.count < VEC_DEPTH "vector FIFO overflow";
        vec_fifo.entry[vec_fifo.count] := returned;
        vec_fifo.count := vec_fifo.count + 1;
      endif;
    endif;

    -- sequencer issue
    if phase = RUN & !root_hold & next_slot < RUN_SLOTS then
      root_nxt := next_slot;
      next_slot := next_slot + 1;
      progress := true;
    endif;

    -- hold registers; the collector's takes the stop state of the next cycle
    root_hold := hold_ret[RETURN_STAGES - 2] | coll_hold;
    for k : 0 .. RETURN_STAGES - 2 do
      if k < RETURN_STAGES - 2 then
        hold_ret[RETURN_STAGES - 2 - k] := hold_ret[RETURN_STAGES - 3 - k];
      else
        hold_ret[0] := tree_hold;
      endif;
    endfor;
    for i : wrap_t do
      wrap_hold[i] := wrap_hold_nxt[i];
    endfor;
    coll_hold := stop_hold() | vec_level >= VEC_DEPTH - WINDOW;

    -- pipeline registers
    for k : 0 .. RETURN_STAGES - 1 do
      if k < RETURN_STAGES - 1 then
        flags[RETURN_STAGES - 1 - k] := flags[RETURN_STAGES - 2 - k];
      else
        flags[0] := flags_nxt;
      endif;
    endfor;
    for k : 0 .. WRAP_STAGES - 1 do
      if k < WRAP_STAGES - 1 then
        copy_slot(wrap[WRAP_STAGES - 2 - k], wrap[WRAP_STAGES - 1 - k]);
      else
        copy_slot(fabric[FABRIC_STAGES - 1], wrap[0]);
      endif;
    endfor;
    for k : 0 .. FABRIC_STAGES - 1 do
      if k < FABRIC_STAGES - 1 then
        copy_slot(fabric[FABRIC_STAGES - 2 - k], fabric[FABRIC_STAGES - 1 - k]);
      else
        copy_slot(root, fabric[0]);
      endif;
    endfor;
    copy_slot(root_nxt, root);
    for k : 0 .. POP_STAGES - 1 do
      if k < POP_STAGES - 1 then
        pop_pipe[POP_STAGES - 1 - k] := pop_pipe[POP_STAGES - 2 - k];
      else
        pop_pipe[0] := pop_nxt;
      endif;
    endfor;
    for k : 0 .. DATA_STAGES - 1 do
      if k < DATA_STAGES - 1 then
        data_pipe[DATA_STAGES - 1 - k] := data_pipe[DATA_STAGES - 2 - k];
      else
        data_pipe[0] := data_nxt;
      endif;
    endfor;

    -- progress bound
    if stopped | progress then
      stall := 0;
    else
      assert stall < STALL_MAX "no issue or consumption within the bound";
      stall := stall + 1;
    endif;
  endif;
end;
end;

-- HOST REQUESTS

ruleset m : mode_t; n : 1 .. STOP_MAX do
rule "start"
  phase = IDLE & (m = STOP_MODE | n = 1)
==>
begin
  assert slots_empty() & capture_empty() "start with leftovers of the last run";
  phase := RUN;
  mode := m;
  if m = STOP_MODE then stop_n := n; endif;
  done := false;
  aborted := false;
  stopped := false;
  log_count := 0;
  log_written := 0;
  overflow := 0;
  next_slot := 0;
  stall := 0;
end;
end;

rule "abort"
  phase = RUN
==>
begin
  phase := ABORTING;
  stopped := false;
  stall := 0;
end;

rule "resume"
  phase = RUN & stopped
==>
begin
  assert log_written = log_count "resume clears a record still on its way to the log";
  log_count := 0;
  log_written := 0;
  stopped := false;
  stall := 0;
end;

rule "core reset"
  phase != IDLE | done | log_count != 0
==>
begin
  reset_all();
end;

-- PROPERTIES

invariant "idle means nothing in flight"
  phase = IDLE -> (slots_empty() & capture_empty());

invariant "stopped only with the window drained at N records"
  stopped -> (phase = RUN & mode = STOP_MODE & log_count = stop_n & root_hold & slots_empty()
              & reads_empty());

invariant "log writes follow requests"
  log_written <= log_count;

invariant "stop mode never counts overflow"
  (phase != IDLE & mode = STOP_MODE) -> overflow = 0;

invariant "slots in flight are consecutive and end at the last issued one"
  slots_consecutive();

invariant "every pending fail is held once in its FIFO and once as a vector bit"
  forall i : wrap_t do
    fail_fifo[i].count = pending_bits(i)
  endforall;

liveness "run reaches idle"
  phase = IDLE;
