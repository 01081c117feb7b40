-- descriptor programs with prefetch and one wake shared by the ring and image programs

const
  PROGRAMS: 2;
  SLOTS: 3;
  ZMAX: 2;
  RING_PROGRAM: 0;

type
  program_t: 0..PROGRAMS-1;
  slot_t: 0..SLOTS-1;
  z_t: 1..ZMAX;
  pos_t: 0..ZMAX;

  branch_t: record
    valid: boolean;
    slot: slot_t;
  end;

  block_t: record
    used: boolean;
    z: z_t;
    done: pos_t;
    branch: branch_t;
  end;

  copy_t: record
    slot: slot_t;
    z: z_t;
    branch: branch_t;
  end;

  next_e: enum { NextEmpty, NextPending, NextFull };
  message_e: enum { MsgNone, MsgFetch, MsgBranch };

  response_t: record
    kind: message_e;
    block: copy_t;
    branch: branch_t;
  end;

  engine_t: record
    has_current: boolean;
    current: copy_t;
    position: pos_t;
    next: next_e;
    prefetched: copy_t;
    rereading: boolean;
    wake: boolean;
  end;

var
  memory: array [program_t] of array [slot_t] of block_t;
  engine: array [program_t] of engine_t;
  response: array [program_t] of response_t;
  tail: array [program_t] of slot_t;
  wake_owed: boolean;

function waiting(p: program_t): boolean;
begin
  return engine[p].has_current
    & engine[p].position = engine[p].current.z
    & !engine[p].current.branch.valid;
end;

-- the last descriptor of the last known block is current, or the program waits after it
function in_last_buffer(p: program_t): boolean;
begin
  return engine[p].has_current
    & engine[p].position + 1 >= engine[p].current.z
    & !engine[p].current.branch.valid;
end;

procedure clear_block(p: program_t; s: slot_t);
begin
  memory[p][s].used := false;
  undefine memory[p][s].z;
  undefine memory[p][s].done;
  undefine memory[p][s].branch;
end;

startstate "one block per program, run set"
  for p: program_t do
    for s: slot_t do
      clear_block(p, s);
    end;
    memory[p][0].used := true;
    memory[p][0].z := 1;
    memory[p][0].done := 0;
    memory[p][0].branch.valid := false;
    undefine memory[p][0].branch.slot;
    tail[p] := 0;

    -- run set loads the command pointer
    engine[p].has_current := false;
    undefine engine[p].current;
    undefine engine[p].position;
    engine[p].next := NextPending;
    undefine engine[p].prefetched;
    engine[p].rereading := false;
    engine[p].wake := false;

    response[p].kind := MsgFetch;
    response[p].block.slot := 0;
    response[p].block.z := 1;
    response[p].block.branch := memory[p][0].branch;
    undefine response[p].branch;
  end;
  wake_owed := false;
end;

-- software

-- image blocks have one descriptor, to keep the state count down
ruleset p: program_t; s: slot_t; z: z_t do
  rule "software appends a block"
    !memory[p][s].used & (p = RING_PROGRAM | z = 1)
  ==>
  begin
    memory[p][s].used := true;
    memory[p][s].z := z;
    memory[p][s].done := 0;
    memory[p][s].branch.valid := false;
    undefine memory[p][s].branch.slot;

    -- the branch word of the old tail is written after the new block
    memory[p][tail[p]].branch.valid := true;
    memory[p][tail[p]].branch.slot := s;

    tail[p] := s;
    wake_owed := true;
  end;
end;

-- one wake write may cover several appends, and may come at any later time
rule "software writes wake"
  wake_owed
==>
begin
  for p: program_t do
    engine[p].wake := true;
  end;
  wake_owed := false;
end;

-- a completed block is reclaimed once a buffer of its successor has completed
ruleset p: program_t; s: slot_t do
  rule "software reclaims a block"
    memory[p][s].used
    & memory[p][s].done = memory[p][s].z
    & s != tail[p]
    & memory[p][s].branch.valid
    & memory[p][memory[p][s].branch.slot].used
    & memory[p][memory[p][s].branch.slot].done > 0
  ==>
  begin
    clear_block(p, s);
  end;
end;

-- a read returns what memory holds when the request is issued

procedure issue(p: program_t; kind: message_e; s: slot_t);
begin
  if !memory[p][s].used then
    error "engine reads a block that software has reclaimed";
  end;
  response[p].kind := kind;
  if kind = MsgFetch then
    response[p].block.slot := s;
    response[p].block.z := memory[p][s].z;
    response[p].block.branch := memory[p][s].branch;
    undefine response[p].branch;
  else
    response[p].branch := memory[p][s].branch;
    undefine response[p].block;
  end;
end;

-- engine

ruleset p: program_t do
  rule "engine takes a response"
    response[p].kind != MsgNone
  ==>
  begin
    switch response[p].kind
    case MsgFetch:
      if engine[p].next != NextPending then
        error "block arrives that the engine did not fetch";
      end;
      engine[p].next := NextFull;
      engine[p].prefetched := response[p].block;
    case MsgBranch:
      if !engine[p].rereading | !in_last_buffer(p) then
        error "branch arrives that the engine did not re-read";
      end;
      engine[p].rereading := false;
      if response[p].branch.valid then
        engine[p].current.branch := response[p].branch;
      end;
    end;
    response[p].kind := MsgNone;
    undefine response[p].block;
    undefine response[p].branch;
  end;

  rule "engine prefetches the next block"
    engine[p].has_current
    & engine[p].current.branch.valid
    & engine[p].next = NextEmpty
    & response[p].kind = MsgNone
  ==>
  begin
    engine[p].next := NextPending;
    issue(p, MsgFetch, engine[p].current.branch.slot);
  end;

  rule "engine consumes a buffer"
    engine[p].has_current & engine[p].position < engine[p].current.z
  ==>
  var s: slot_t;
  begin
    s := engine[p].current.slot;
    if !memory[p][s].used | memory[p][s].z != engine[p].current.z then
      error "buffer of a reclaimed block consumed";
    end;
    if memory[p][s].done != engine[p].position then
      error "buffer consumed twice or out of order";
    end;
    memory[p][s].done := memory[p][s].done + 1;
    engine[p].position := engine[p].position + 1;
  end;

  rule "engine moves to the next block"
    engine[p].next = NextFull
    & (!engine[p].has_current
       | (engine[p].position = engine[p].current.z & engine[p].current.branch.valid))
  ==>
  begin
    if engine[p].has_current & engine[p].prefetched.slot != engine[p].current.branch.slot then
      error "prefetched block is not the branch target";
    end;
    if memory[p][engine[p].prefetched.slot].done != 0 then
      error "block entered with buffers already consumed";
    end;
    engine[p].has_current := true;
    engine[p].current := engine[p].prefetched;
    engine[p].position := 0;
    engine[p].next := NextEmpty;
    undefine engine[p].prefetched;
  end;

  -- the flag is cleared as the branch is re-read, which may be at any time from the moment the
  -- last descriptor of the last block becomes current
  rule "engine re-reads the last branch"
    in_last_buffer(p)
    & engine[p].wake
    & !engine[p].rereading
    & response[p].kind = MsgNone
  ==>
  begin
    engine[p].wake := false;
    engine[p].rereading := true;
    issue(p, MsgBranch, engine[p].current.slot);
  end;
end;

-- no lost append: an engine parked with nothing to wake it has found every block
ruleset p: program_t do
  invariant "no lost append"
    (waiting(p) & !engine[p].rereading & !engine[p].wake & !wake_owed
     & response[p].kind = MsgNone)
    -> !memory[p][engine[p].current.slot].branch.valid;
end;
