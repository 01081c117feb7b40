-- firing credits, tokens, ring release and suspended SVD jobs with two contexts

const
  CONTEXTS: 2;
  SLOTS: 3;
  FRAMES: 2;
  HOP: 1;
  RING: 3;
  STOPS: true;
  KILLS: true;
  PREEMPT: true;
  SUSPENDED_SELECTABLE: true;
  ISSUE_DEPTH: 4;
  TOKEN_DEPTH: 3;
  OUTPUT_DEPTH: 1;
  MAX_ANGLES: 2;

type
  ctx_t: 0..CONTEXTS-1;
  credit_t: 0..SLOTS;
  ring_t: 0..RING;
  angle_count_t: 1..MAX_ANGLES;
  angle_t: 0..MAX_ANGLES;
  token_index_t: 0..TOKEN_DEPTH-1;
  token_count_t: 0..TOKEN_DEPTH;
  output_index_t: 0..OUTPUT_DEPTH-1;
  output_count_t: 0..OUTPUT_DEPTH;
  issue_index_t: 0..ISSUE_DEPTH-1;
  issue_count_t: 0..ISSUE_DEPTH;

  -- a suspended job waits for the write responses of its save, then can be resumed
  suspend_t: enum { NoJob, SaveWrites, Resumable };

  -- an empty issue closes a dead context's group and holds no slot
  issue_t: record
    ctx: ctx_t;
    first: boolean;
    last: boolean;
    empty: boolean;
  end;

  token_t: record
    ctx: ctx_t;
    first: boolean;
    last: boolean;
    full: boolean;
  end;

  buffer_t: record
    open: boolean;
    ctx: ctx_t;
    broken: boolean;
  end;

  context_t: record
    run: boolean;
    dead: boolean;
    free: ring_t;
    reserved: ring_t;
    held: ring_t;
    suspend: suspend_t;
  end;

var
  context: array [ctx_t] of context_t;
  angles: array [ctx_t] of angle_count_t;

  -- scheduler
  credits: credit_t;
  granting: boolean;
  group_ctx: ctx_t;
  next_angle: angle_t;

  -- issue records held by the ingress, oldest first
  issues: array [issue_index_t] of issue_t;
  issue_count: issue_count_t;

  -- tokens to the beamformer, oldest first
  tokens: array [token_index_t] of token_t;
  token_count: token_count_t;

  -- beamformer and compound
  bf_busy: boolean;
  bf_token: token_t;
  buffers: array [0..1] of buffer_t;
  buffer_next: 0..1;

  -- compound output to the DMA
  outputs: array [output_index_t] of ctx_t;
  output_count: output_count_t;

  -- SVD engine
  job_running: boolean;
  job_ctx: ctx_t;
  saving: boolean;

function active(c: ctx_t): boolean;
begin
  return context[c].run
    | context[c].reserved > 0
    | context[c].held > 0
    | (job_running & job_ctx = c)
    | context[c].suspend != NoJob
    | (granting & group_ctx = c);
end;

-- selectable as the SVD engine chooses: a ready ensemble, or a resumable suspended job
function selectable(c: ctx_t): boolean;
begin
  if !context[c].run | context[c].dead then
    return false;
  end;
  if context[c].suspend = NoJob then
    return context[c].held >= FRAMES;
  end;
  if context[c].suspend = Resumable then
    return SUSPENDED_SELECTABLE | context[c].held >= 2 * FRAMES;
  end;
  return false;
end;

function slot_issues(): credit_t;
var count: credit_t;
begin
  count := 0;
  for i: issue_index_t do
    if i < issue_count then
      if !issues[i].empty then
        count := count + 1;
      end;
    end;
  end;
  return count;
end;

function full_tokens(): credit_t;
var count: credit_t;
begin
  count := 0;
  for i: token_index_t do
    if i < token_count then
      if tokens[i].full then
        count := count + 1;
      end;
    end;
  end;
  return count;
end;

procedure push_token(c: ctx_t; first: boolean; last: boolean; full: boolean);
begin
  if token_count = TOKEN_DEPTH then
    error "token queue overflow";
  end;
  tokens[token_count].ctx := c;
  tokens[token_count].first := first;
  tokens[token_count].last := last;
  tokens[token_count].full := full;
  token_count := token_count + 1;
end;

procedure pop_issue();
begin
  for i: issue_index_t do
    if i + 1 < issue_count then
      issues[i] := issues[i + 1];
    end;
  end;
  issue_count := issue_count - 1;
  undefine issues[issue_count];
end;

procedure release_ring(c: ctx_t; count: ring_t);
begin
  context[c].free := context[c].free + count;
end;

startstate "both contexts run with empty rings"
  for c: ctx_t do
    context[c].run := true;
    context[c].dead := false;
    context[c].free := RING;
    context[c].reserved := 0;
    context[c].held := 0;
    context[c].suspend := NoJob;
  end;
  angles[0] := MAX_ANGLES;
  angles[1] := 1;
  credits := SLOTS;
  granting := false;
  undefine group_ctx;
  next_angle := 0;
  undefine issues;
  issue_count := 0;
  undefine tokens;
  token_count := 0;
  bf_busy := false;
  undefine bf_token;
  for b: 0..1 do
    buffers[b].open := false;
    undefine buffers[b].ctx;
    undefine buffers[b].broken;
  end;
  buffer_next := 0;
  undefine outputs;
  output_count := 0;
  job_running := false;
  undefine job_ctx;
  saving := false;
end;

-- scheduler: admission reserves one ring frame, groups one after another
ruleset c: ctx_t do
  rule "scheduler admits a group"
    !granting & context[c].run & !context[c].dead & context[c].free > 0
  ==>
  begin
    context[c].free := context[c].free - 1;
    context[c].reserved := context[c].reserved + 1;
    granting := true;
    group_ctx := c;
    next_angle := 0;
  end;
end;

procedure issue_next(empty: boolean);
begin
  issues[issue_count].ctx := group_ctx;
  issues[issue_count].first := next_angle = 0;
  issues[issue_count].last := next_angle + 1 = angles[group_ctx];
  issues[issue_count].empty := empty;
  issue_count := issue_count + 1;
  next_angle := next_angle + 1;
  if next_angle = angles[group_ctx] then
    granting := false;
    undefine group_ctx;
    next_angle := 0;
  end;
end;

rule "scheduler grants the next firing"
  granting & !context[group_ctx].dead & credits > 0 & issue_count < ISSUE_DEPTH
==>
begin
  credits := credits - 1;
  issue_next(false);
end;

rule "scheduler issues an empty firing of a dead group"
  granting & context[group_ctx].dead & issue_count < ISSUE_DEPTH
==>
begin
  issue_next(true);
end;

-- ingress: the oldest grant's firing arrives whole or is lost; its token keeps grant order
rule "ingress stores a firing"
  issue_count > 0 & !issues[0].empty & !context[issues[0].ctx].dead & token_count < TOKEN_DEPTH
==>
begin
  push_token(issues[0].ctx, issues[0].first, issues[0].last, true);
  pop_issue();
end;

-- a lost firing, or the firing of a dead context, which is dropped as it arrives
rule "ingress retires a firing"
  issue_count > 0 & !issues[0].empty & token_count < TOKEN_DEPTH
==>
begin
  push_token(issues[0].ctx, issues[0].first, issues[0].last, false);
  pop_issue();
  credits := credits + 1;
end;

rule "ingress passes an empty issue"
  issue_count > 0 & issues[0].empty & token_count < TOKEN_DEPTH
==>
begin
  push_token(issues[0].ctx, issues[0].first, issues[0].last, false);
  pop_issue();
end;

-- beamformer takes tokens in order
rule "beamformer takes a token"
  !bf_busy & token_count > 0
==>
begin
  bf_busy := true;
  bf_token := tokens[0];
  for i: token_index_t do
    if i + 1 < token_count then
      tokens[i] := tokens[i + 1];
    end;
  end;
  token_count := token_count - 1;
  undefine tokens[token_count];
end;

-- compound: buffers open and close on token boundaries; the last angle needs output space
rule "beamformer finishes a token"
  bf_busy
  & !(bf_token.last & output_count = OUTPUT_DEPTH)
==>
var b: 0..1;
var c: ctx_t;
begin
  c := bf_token.ctx;
  if bf_token.first then
    b := buffer_next;
    if buffers[b].open then
      error "buffer opened twice";
    end;
    buffers[b].open := true;
    buffers[b].ctx := c;
    buffers[b].broken := false;
  else
    b := 1 - buffer_next;
    if !buffers[b].open | buffers[b].ctx != c then
      error "token of a group whose buffer is not open";
    end;
  end;
  if !bf_token.full then
    buffers[b].broken := true;
  else
    credits := credits + 1;
  end;
  if bf_token.first then
    buffer_next := 1 - buffer_next;
  end;

  if bf_token.last then
    if buffers[b].broken then
      context[c].reserved := context[c].reserved - 1;
      release_ring(c, 1);
    else
      outputs[output_count] := c;
      output_count := output_count + 1;
    end;
    buffers[b].open := false;
    undefine buffers[b].ctx;
    undefine buffers[b].broken;
  end;
  bf_busy := false;
  undefine bf_token;
end;

-- DMA: a frame is written into the ring or dropped when the ring program has ended
ruleset written: boolean do
  rule "dma takes a frame"
    output_count > 0
  ==>
  var c: ctx_t;
  begin
    c := outputs[0];
    for i: output_index_t do
      if i + 1 < output_count then
        outputs[i] := outputs[i + 1];
      end;
    end;
    output_count := output_count - 1;
    undefine outputs[output_count];
    context[c].reserved := context[c].reserved - 1;
    if written & !context[c].dead then
      context[c].held := context[c].held + 1;
    else
      release_ring(c, 1);
    end;
  end;
end;

-- SVD: an ensemble is ready with FRAMES written frames; its end releases HOP of them
ruleset c: ctx_t do
  rule "svd starts a job"
    !job_running & context[c].suspend = NoJob & selectable(c)
  ==>
  begin
    job_running := true;
    job_ctx := c;
  end;

  rule "svd resumes a suspended job"
    !job_running & context[c].suspend = Resumable & selectable(c)
  ==>
  begin
    job_running := true;
    job_ctx := c;
    context[c].suspend := NoJob;
  end;
end;

-- preemption at a sweep boundary while another context is selectable; the job keeps its frames
rule "svd preempts a job"
  PREEMPT & job_running & !saving & context[job_ctx].run & !context[job_ctx].dead
  & exists d: ctx_t do d != job_ctx & selectable(d) endexists
==>
begin
  saving := true;
end;

rule "svd hands the store over after the save"
  job_running & saving & context[job_ctx].run & !context[job_ctx].dead
==>
begin
  context[job_ctx].suspend := SaveWrites;
  job_running := false;
  undefine job_ctx;
  saving := false;
end;

rule "the hold limit cuts a save"
  job_running & saving
==>
begin
  saving := false;
end;

-- the last write response of a save; a stopped or dead context drops the job then
ruleset c: ctx_t do
  rule "save writes answered"
    context[c].suspend = SaveWrites
  ==>
  begin
    if context[c].run & !context[c].dead then
      context[c].suspend := Resumable;
    else
      context[c].suspend := NoJob;
    end;
  end;

  rule "svd drops a resumable job of a stopped or dead context"
    context[c].suspend = Resumable & (!context[c].run | context[c].dead)
  ==>
  begin
    context[c].suspend := NoJob;
  end;
end;

rule "svd ends a job"
  job_running & !saving & context[job_ctx].run & !context[job_ctx].dead
==>
var c: ctx_t;
begin
  c := job_ctx;
  context[c].held := context[c].held - HOP;
  release_ring(c, HOP);
  job_running := false;
  undefine job_ctx;
end;

-- a kill aborts at once, a run clear at the next boundary
rule "svd abandons a job"
  job_running & (!context[job_ctx].run | context[job_ctx].dead)
==>
begin
  job_running := false;
  undefine job_ctx;
  saving := false;
end;

-- run clear and run set
ruleset c: ctx_t do
  rule "software clears run"
    STOPS & context[c].run
  ==>
  begin
    context[c].run := false;
  end;

  rule "svd releases the frames of a stopped context"
    !context[c].run
    & context[c].reserved = 0
    & context[c].held > 0
    & !(job_running & job_ctx = c)
    & context[c].suspend = NoJob
    & !(granting & group_ctx = c)
  ==>
  begin
    release_ring(c, context[c].held);
    context[c].held := 0;
  end;

  rule "a unit kills the context"
    KILLS & context[c].run & !context[c].dead
  ==>
  begin
    context[c].dead := true;
  end;

  rule "software clears dead"
    context[c].dead & !active(c)
  ==>
  begin
    context[c].dead := false;
  end;

  rule "software sets run"
    STOPS & !active(c) & !context[c].dead
  ==>
  begin
    if context[c].free != RING then
      error "ring not whole when run is set";
    end;
    context[c].run := true;
  end;
end;

invariant "slot credits conserved"
  credits + slot_issues() + full_tokens() + (bf_busy & bf_token.full ? 1 : 0) = SLOTS;

ruleset c: ctx_t do
  invariant "free plus held is the ring"
    context[c].free + context[c].reserved + context[c].held = RING;
end;

invariant "one group at a time in the compound buffers"
  !(buffers[0].open & buffers[1].open);

ruleset c: ctx_t do
  invariant "a suspended job holds its ensemble"
    context[c].suspend != NoJob -> context[c].held >= FRAMES;
end;

invariant "a save only in a running job"
  saving -> job_running;

-- from every state each context can still drain its admitted groups and have its frames filtered
ruleset c: ctx_t do
  liveness "admitted groups drain"
    context[c].reserved = 0 & !(granting & group_ctx = c);

  liveness "ensembles get filtered"
    context[c].held < FRAMES;
end;
