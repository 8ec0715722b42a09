-- Order lifecycle between the gate and the exchange, one client order key

const
  QMAX: 3;
  PMAX: 2;
  DEPTH: 3;
  NMAX: 24;

type
  qty_t: 0..QMAX;
  price_t: 1..PMAX;
  notional_t: 0..NMAX;
  open_qty_t: 0..8;
  pend_t: enum { PNONE, PNEW, PCXL, PREP };
  req_kind_t: enum { RNEW, RCXL, RREP };
  ans_kind_t: enum { ACK_NEW, ACK_REP, FILL, CXL_ACK, CXL_UNSOL, REJ_NEW, REJ_CXL, REJ_REP };
  req_t: record
    kind: req_kind_t;
    p: price_t;
    t: qty_t;
  end;
  ans_t: record
    kind: ans_kind_t;
    f: qty_t;
  end;
  req_idx_t: 0..DEPTH-1;
  req_cnt_t: 0..DEPTH;

var
  -- gate order entry
  g_valid: boolean;
  g_closed: boolean;
  g_pend: pend_t;
  g_p: price_t;
  g_t: qty_t;
  g_e: qty_t;
  g_p2: price_t;
  g_t2: qty_t;
  -- gate open exposure of this order
  g_on: notional_t;
  g_oq: open_qty_t;
  -- mass cancel
  mc_active: boolean;
  mc_done: boolean;
  -- exchange view
  x_live: boolean;
  x_p: price_t;
  x_t: qty_t;
  x_e: qty_t;
  -- channels, in order
  req: array [req_idx_t] of req_t;
  req_n: req_cnt_t;
  ans: array [req_idx_t] of ans_t;
  ans_n: req_cnt_t;

procedure push_req(k: req_kind_t; p: price_t; t: qty_t);
begin
  assert req_n < DEPTH "request channel overflow";
  req[req_n].kind := k;
  req[req_n].p := p;
  req[req_n].t := t;
  req_n := req_n + 1;
end;

procedure pop_req();
begin
  for i: 0..DEPTH-2 do
    req[i] := req[i+1];
  end;
  undefine req[DEPTH-1];
  req_n := req_n - 1;
end;

procedure push_ans(k: ans_kind_t; f: qty_t);
begin
  assert ans_n < DEPTH "answer channel overflow";
  ans[ans_n].kind := k;
  ans[ans_n].f := f;
  ans_n := ans_n + 1;
end;

procedure pop_ans();
begin
  for i: 0..DEPTH-2 do
    ans[i] := ans[i+1];
  end;
  undefine ans[DEPTH-1];
  ans_n := ans_n - 1;
end;

procedure release(n: 0..NMAX; q: 0..8);
begin
  assert g_on >= n "open notional would go below zero";
  assert g_oq >= q "open quantity would go below zero";
  g_on := g_on - n;
  g_oq := g_oq - q;
end;

procedure delete_order();
begin
  g_valid := false;
  g_closed := false;
  g_pend := PNONE;
  undefine g_p;
  undefine g_t;
  undefine g_e;
  undefine g_p2;
  undefine g_t2;
end;

function remaining(): qty_t;
begin
  if g_t > g_e then
    return g_t - g_e;
  else
    return 0;
  end;
end;

function min_q(a: qty_t; b: qty_t): qty_t;
begin
  if a < b then return a; else return b; end;
end;

startstate
begin
  g_valid := false;
  g_closed := false;
  g_pend := PNONE;
  undefine g_p;
  undefine g_t;
  undefine g_e;
  undefine g_p2;
  undefine g_t2;
  g_on := 0;
  g_oq := 0;
  mc_active := false;
  mc_done := false;
  x_live := false;
  undefine x_p;
  undefine x_t;
  undefine x_e;
  undefine req;
  req_n := 0;
  undefine ans;
  ans_n := 0;
end;

-- Client requests accepted by the gate; rejected ones change nothing

ruleset p: price_t; t: 1..QMAX do
  rule "gate accepts new"
    !g_valid & !mc_active & !mc_done & req_n < DEPTH
  ==>
  begin
    g_valid := true;
    g_closed := false;
    g_pend := PNEW;
    g_p := p;
    g_t := t;
    g_e := 0;
    g_on := g_on + p * t;
    g_oq := g_oq + t;
    push_req(RNEW, p, t);
  end;

  rule "gate accepts replace"
    g_valid & !g_closed & g_pend = PNONE & t > g_e & !mc_active & !mc_done
    & req_n < DEPTH
  ==>
  begin
    g_pend := PREP;
    g_p2 := p;
    g_t2 := t;
    g_on := g_on + p * t;
    g_oq := g_oq + t;
    push_req(RREP, p, t);
  end;
end;

rule "gate accepts cancel, or the walker generates one"
  g_valid & !g_closed & g_pend = PNONE & req_n < DEPTH
==>
begin
  g_pend := PCXL;
  push_req(RCXL, 1, 0);
end;

rule "host starts mass cancel"
  !mc_active & !mc_done
==>
begin
  mc_active := true;
end;

rule "mass cancel completes after a pass with no order left"
  mc_active & !g_valid
==>
begin
  mc_active := false;
  mc_done := true;
end;

rule "host clears the kill after the mass cancel"
  mc_done
==>
begin
  mc_done := false;
end;

-- Exchange

rule "exchange accepts new"
  req_n > 0 & req[0].kind = RNEW & ans_n < DEPTH
==>
begin
  assert !x_live "new order for a live key";
  x_live := true;
  x_p := req[0].p;
  x_t := req[0].t;
  x_e := 0;
  pop_req();
  push_ans(ACK_NEW, 0);
end;

rule "exchange rejects new"
  req_n > 0 & req[0].kind = RNEW & ans_n < DEPTH
==>
begin
  pop_req();
  push_ans(REJ_NEW, 0);
end;

rule "exchange cancels on request"
  req_n > 0 & req[0].kind = RCXL & x_live & ans_n < DEPTH
==>
begin
  x_live := false;
  undefine x_p;
  undefine x_t;
  undefine x_e;
  pop_req();
  push_ans(CXL_ACK, 0);
end;

rule "exchange rejects cancel"
  req_n > 0 & req[0].kind = RCXL & ans_n < DEPTH
==>
begin
  pop_req();
  push_ans(REJ_CXL, 0);
end;

rule "exchange accepts replace"
  req_n > 0 & req[0].kind = RREP & x_live & req[0].t > x_e & ans_n < DEPTH
==>
begin
  x_p := req[0].p;
  x_t := req[0].t;
  pop_req();
  push_ans(ACK_REP, 0);
end;

rule "exchange rejects replace"
  req_n > 0 & req[0].kind = RREP & ans_n < DEPTH
==>
begin
  pop_req();
  push_ans(REJ_REP, 0);
end;

ruleset f: 1..QMAX do
  rule "exchange fills"
    x_live & x_e + f <= x_t & ans_n < DEPTH
  ==>
  begin
    x_e := x_e + f;
    push_ans(FILL, f);
    if x_e = x_t then
      x_live := false;
      undefine x_p;
      undefine x_t;
      undefine x_e;
    end;
  end;
end;

rule "exchange cancels on its own"
  x_live & ans_n < DEPTH
==>
begin
  x_live := false;
  undefine x_p;
  undefine x_t;
  undefine x_e;
  push_ans(CXL_UNSOL, 0);
end;

-- Gate applies feedback, per the release table of the specification

rule "gate applies feedback"
  ans_n > 0
==>
var
  r: qty_t;
  m: qty_t;
  f: qty_t;
begin
  assert g_valid "feedback names no order";
  r := remaining();
  switch ans[0].kind
  case ACK_NEW:
    assert g_pend = PNEW & !g_closed "ack of new without a pending new";
    g_pend := PNONE;
  case ACK_REP:
    assert g_pend = PREP & !g_closed "ack of replace without a pending replace";
    m := min_q(g_e, g_t2);
    release(g_p * r + g_p2 * m, r + m);
    g_p := g_p2;
    g_t := g_t2;
    undefine g_p2;
    undefine g_t2;
    g_pend := PNONE;
    if g_e >= g_t then
      delete_order();
    end;
  case FILL:
    f := ans[0].f;
    assert f <= r "overfill";
    release(g_p * min_q(f, r), min_q(f, r));
    g_e := g_e + f;
    if g_e >= g_t then
      if g_pend = PNONE then
        delete_order();
      else
        g_closed := true;
      end;
    end;
  case CXL_ACK:
    assert g_pend = PCXL "cancel-ack without a pending cancel";
    release(g_p * r, r);
    delete_order();
  case CXL_UNSOL:
    release(g_p * r, r);
    if g_pend = PNONE | g_closed then
      -- a closed order holds nothing on its old terms
      if g_pend = PNONE then
        delete_order();
      end;
    else
      g_t := g_e;
      g_closed := true;
    end;
  case REJ_NEW:
    assert g_pend = PNEW "reject of new without a pending new";
    release(g_p * r, r);
    delete_order();
  case REJ_CXL:
    assert g_pend = PCXL "reject of cancel without a pending cancel";
    g_pend := PNONE;
    if g_closed then
      delete_order();
    end;
  case REJ_REP:
    assert g_pend = PREP "reject of replace without a pending replace";
    release(g_p2 * g_t2, g_t2);
    undefine g_p2;
    undefine g_t2;
    g_pend := PNONE;
    if g_closed then
      delete_order();
    end;
  end;
  pop_ans();
end;

-- Properties

invariant "no order holds exposure once deleted"
  !g_valid -> (g_on = 0 & g_oq = 0);

invariant "quiet channels leave the gate agreeing with the exchange"
  (req_n = 0 & ans_n = 0) ->
    ((x_live -> (g_valid & !g_closed & g_pend = PNONE & g_p = x_p & g_t = x_t
                  & g_e = x_e & g_on = x_p * (x_t - x_e) & g_oq = x_t - x_e))
     & (!x_live -> !g_valid));

invariant "a completed mass cancel leaves nothing live"
  mc_done -> (!x_live & !g_valid);
