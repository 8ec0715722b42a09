-- Read-modify-write table pipeline with forwarding and poison, cycle by cycle

const
  ADDRS: 2;
  VMAX: 2;
  DEPTH: 8;

type
  addr_t: 0..ADDRS-1;
  val_t: 0..VMAX;
  kind_t: enum { ORDER, INCREASE, RELEASE, SCRUB, RESTORE };
  stage_t: 0..DEPTH-1;
  phase8_t: 0..7;
  word_t: record
    val: val_t;
    poison: boolean;
  end;
  op_t: record
    valid: boolean;
    kind: kind_t;
    addr: addr_t;
    accept: boolean;
    val: val_t;
    poison: boolean;
    rd: word_t;
  end;

var
  cycle: phase8_t;
  -- pipe[0] read this cycle (the word read rides with the op), pipe[1] data
  -- back, pipe[2] corrected, pipe[3] X1 merge, pipe[4] X2 commit, pipe[5]
  -- write; pipe[6] and pipe[7] only keep results for forwarding
  pipe: array [stage_t] of op_t;
  sram: array [addr_t] of word_t;
  golden: array [addr_t] of word_t;

function apply(k: kind_t; accept: boolean; v: val_t): val_t;
begin
  switch k
  case ORDER:
    if accept & v < VMAX then return v + 1; else return v; end;
  case INCREASE:
    if v < VMAX then return v + 1; else return v; end;
  case RELEASE:
    if v > 0 then return v - 1; else return v; end;
  case SCRUB:
    return v;
  case RESTORE:
    return 0;
  end;
end;

procedure clear_op(s: stage_t);
begin
  pipe[s].valid := false;
  undefine pipe[s].kind;
  undefine pipe[s].addr;
  undefine pipe[s].accept;
  undefine pipe[s].val;
  undefine pipe[s].poison;
  undefine pipe[s].rd;
end;

-- Advance one cycle; a new op, if any, enters the read stage
procedure tick(issue: boolean; k: kind_t; a: addr_t; acc: boolean);
var
  m: word_t;
  hit: boolean;
begin
  -- write stage: the op in pipe[5] writes its result
  if pipe[5].valid then
    sram[pipe[5].addr].val := pipe[5].val;
    sram[pipe[5].addr].poison := pipe[5].poison;
  end;

  -- X2: commit, the golden copy follows the serial order
  if pipe[4].valid then
    if pipe[4].poison then
      golden[pipe[4].addr].poison := true;
    end;
    if pipe[4].kind = RESTORE then
      golden[pipe[4].addr].poison := false;
    end;
    golden[pipe[4].addr].val := apply(pipe[4].kind, pipe[4].accept,
                                      golden[pipe[4].addr].val);
  end;

  -- X1: merge corrected data with older ops whose write lands after the read
  if pipe[3].valid then
    m := pipe[3].rd;
    hit := false;
    for s := 4 to DEPTH-1 do
      if !hit & pipe[s].valid & pipe[s].addr = pipe[3].addr then
        m.val := pipe[s].val;
        m.poison := pipe[s].poison;
        hit := true;
      end;
    end;
    -- every op sees every earlier committed update exactly once
    if !m.poison & !golden[pipe[3].addr].poison then
      assert m.val = golden[pipe[3].addr].val "merged value differs from serial order";
    end;
    assert golden[pipe[3].addr].poison -> m.poison "poison lost through forwarding";
    if pipe[3].kind = RESTORE then
      pipe[3].poison := false;
    else
      pipe[3].poison := m.poison;
    end;
    pipe[3].val := apply(pipe[3].kind, pipe[3].accept, m.val);
  end;

  -- shift
  for s := DEPTH-1 to 1 by -1 do
    pipe[s] := pipe[s-1];
  end;
  if issue then
    pipe[0].valid := true;
    pipe[0].kind := k;
    pipe[0].addr := a;
    pipe[0].accept := acc;
    undefine pipe[0].val;
    undefine pipe[0].poison;
    pipe[0].rd := sram[a];
  else
    clear_op(0);
  end;
  if cycle = 7 then cycle := 0; else cycle := cycle + 1; end;
end;

startstate
begin
  cycle := 0;
  for s: stage_t do
    clear_op(s);
  end;
  for a: addr_t do
    sram[a].val := 0;
    sram[a].poison := false;
    golden[a].val := 0;
    golden[a].poison := false;
  end;
end;

-- The order op owns the read cycle at offset 0 of every eight
ruleset a: addr_t; acc: boolean do
  rule "order op in its slot"
    cycle = 0
  ==>
  begin
    tick(true, ORDER, a, acc);
  end;
end;

-- Other sources take the remaining read cycles
ruleset k: kind_t; a: addr_t do
  rule "feedback, scrub or host op"
    k != ORDER & cycle != 0 & (cycle % 2) = 0
  ==>
  begin
    tick(true, k, a, true);
  end;
end;

rule "idle cycle"
  true
==>
begin
  tick(false, SCRUB, 0, false);
end;

-- A double-bit error lands in a stored word
ruleset a: addr_t do
  rule "double-bit error in the SRAM"
    !sram[a].poison
  ==>
  begin
    sram[a].poison := true;
  end;
end;

invariant "one op per two cycles"
  forall s: 0..5 do
    !(pipe[s].valid & pipe[s+1].valid)
  end;
