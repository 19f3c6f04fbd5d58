-- Message model of the interval, release, victimization and rollback protocol
-- between rdd_ivl, rdd_rcm, rdd_vsb, rdd_rpl and rdd_rbk, and of the triple
-- build's votes and resynchronization.

const
  -- model/Makefile builds ivl_triple from this file with TRIPLE set. The
  -- triple variant has no victims and no boundary records, which keeps it
  -- inside the five minutes.
  TRIPLE: false;

  PENDING: 2;
  CKPTS: 3;
  TAGS: 8;
  QLEN: 2;
  VSB: 1;
  RPL: 1;

  -- message kinds
  M_SNAP: 1;
  M_FREE: 2;
  M_FREED: 3;
  M_STORE: 4;
  M_COMMIT: 5;
  M_DISCARD: 6;
  M_CMP_OK: 7;
  M_CMP_BAD: 8;
  M_LOG: 9;
  M_VOTE: 10;

  DRAIN_MAX: 5 * (PENDING + 2) + 7 * QLEN;

  -- vote outcomes, a trailing core outvoted by its core number
  V_EQ: 0;
  V_CHK: 1;
  V_THIRD: 2;
  V_MAIN: 3;
  V_NONE: 4;

  CORE_NONE: 0;
  CORE_CHK: 1;
  CORE_THIRD: 2;

type
  ckpt_t: 0..CKPTS-1;
  tag_t: 0..TAGS-1;
  kind_t: 0..10;
  vote_t: 0..4;
  core_t: 0..2;

  msg_t: record
    kind: kind_t;
    tag: tag_t;
    ckpt: ckpt_t;
    reuse: boolean;
    vote: vote_t;
  end;

  chan_t: record
    n: 0..QLEN;
    q: array[0..QLEN-1] of msg_t;
  end;

  pend_t: record
    used: boolean;
    has_ckpt: boolean;
    ckpt: ckpt_t;
    tag: tag_t;
    bnd: boolean;
  end;

var
  -- channels, in time order per receiver
  to_ivl: chan_t;
  to_rcm: chan_t;
  to_rel: chan_t;

  -- rdd_ivl
  open_rec: boolean;
  open_tag: tag_t;
  pend: array[0..PENDING-1] of pend_t;
  tgt_valid: boolean;
  tgt_ckpt: ckpt_t;
  tgt_tag: tag_t;
  tgt_bnd: boolean;
  frozen: boolean;
  late: 0..2;
  bad_seen: boolean;
  freed_owed: 0..CKPTS;
  victim_wait: boolean;

  -- rdd_sig: closed intervals awaiting their compare
  sig_n: 0..PENDING+2;
  sig_q: array[0..PENDING+1] of tag_t;

  -- rdd_rcm rows
  row_valid: array[ckpt_t] of boolean;

  -- rdd_vsb
  vsb_n: 0..VSB;
  vsb_tag: array[0..VSB-1] of tag_t;
  vsb_commit: tag_t;

  -- rdd_rpl
  rpl_n: 0..RPL;
  rpl_tag: array[0..RPL-1] of tag_t;

  -- rdd_rbk and the core
  rbk_busy: boolean;
  halted: boolean;
  wait_special: boolean;
  special_tag: tag_t;

  -- triple build: recovery kind and the masked core
  resync: boolean;
  resync_cont: boolean;
  mask_core: core_t;

  -- ghost: compare result of each tag since it was last closed
  matched: array[tag_t] of boolean;

  -- ghost: after the target when the main core lost a vote
  voted_bad: array[tag_t] of boolean;

-- channels

procedure send_vote(var c: chan_t; k: kind_t; t: tag_t; ck: ckpt_t; r: boolean; v: vote_t);
begin
  assert c.n < QLEN "channel overflow";
  c.q[c.n].kind := k;
  c.q[c.n].tag := t;
  c.q[c.n].ckpt := ck;
  c.q[c.n].reuse := r;
  c.q[c.n].vote := v;
  c.n := c.n + 1;
end;

procedure send(var c: chan_t; k: kind_t; t: tag_t; ck: ckpt_t; r: boolean);
begin
  send_vote(c, k, t, ck, r, V_EQ);
end;

procedure pop_msg(var c: chan_t);
begin
  for i: 0..QLEN-2 do
    if i + 1 < c.n then
      c.q[i] := c.q[i+1];
    else
      undefine c.q[i];
    endif;
  endfor;
  undefine c.q[QLEN-1];
  c.n := c.n - 1;
end;

-- Outstanding work of the drain, weighted so that every step while halted
-- lowers it. With no stuck state this means the drain always finishes.
function drain_work(): 0..DRAIN_MAX;
var w: 0..DRAIN_MAX;
begin
  w := 5 * sig_n;
  for i: 0..QLEN-1 do
    if i < to_ivl.n then
      if to_ivl.q[i].kind = M_FREED then w := w + 1; else w := w + 4; endif;
    endif;
    if i < to_rcm.n then w := w + 2; endif;
    if i < to_rel.n then w := w + 1; endif;
  endfor;
  return w;
end;

procedure drain_step(before: 0..DRAIN_MAX);
begin
  if halted then
    assert drain_work() < before "drain step without progress";
  endif;
end;

function pend_count(): 0..PENDING;
var n: 0..PENDING;
begin
  n := 0;
  for i: 0..PENDING-1 do
    if pend[i].used then n := n + 1; endif;
  endfor;
  return n;
end;

function ckpt_in_use(k: ckpt_t): boolean;
begin
  if tgt_valid & tgt_ckpt = k then return true; endif;
  for i: 0..PENDING-1 do
    if pend[i].used & pend[i].has_ckpt & pend[i].ckpt = k then return true; endif;
  endfor;
  return false;
end;

function tag_dist(a: tag_t; b: tag_t): 0..TAGS-1;
begin
  return (b + TAGS - a) % TAGS;
end;

procedure shift_down();
begin
  for i: 0..PENDING-2 do
    pend[i] := pend[i+1];
  endfor;
  undefine pend[PENDING-1];
  pend[PENDING-1].used := false;
end;

function special_ok(): boolean;
begin
  return tgt_valid & tgt_bnd & pend_count() = 0 & !open_rec & !frozen;
end;

-- rdd_ivl: a close takes the row released by a forced merge if none is free
procedure ivl_close(bnd: boolean);
var
  k: ckpt_t;
  found: boolean;
  reuse: boolean;
  reuse_k: ckpt_t;
  e: pend_t;
begin
  reuse := false;
  reuse_k := 0;
  if pend_count() = PENDING then
    reuse := true;
    reuse_k := pend[0].ckpt;
    shift_down();
  endif;
  found := false;
  k := 0;
  for i: ckpt_t do
    if !found & !ckpt_in_use(i) & !(reuse & i = reuse_k) then
      k := i;
      found := true;
    endif;
  endfor;
  if reuse then
    if found then
      send(to_rcm, M_FREE, 0, reuse_k, false);
    else
      k := reuse_k;
    endif;
  endif;
  send(to_rcm, M_SNAP, 0, k, reuse & !found);
  e.used := true;
  e.has_ckpt := true;
  e.ckpt := k;
  e.tag := open_tag;
  e.bnd := bnd;
  if pend[0].used & !pend[0].has_ckpt then
    pend[0] := e;
  else
    pend[pend_count()] := e;
  endif;
  matched[open_tag] := false;
  assert sig_n < PENDING + 2 "compare queue overflow";
  sig_q[sig_n] := open_tag;
  sig_n := sig_n + 1;
  open_tag := (open_tag + 1) % TAGS;
  open_rec := false;
  voted_bad[open_tag] := false;
  if bad_seen then late := late + 1; endif;
end;

-- core retires a record

-- the compare latency is fixed, so only a few closes can be ahead of it
function close_room(): boolean;
begin
  return sig_n + to_ivl.n < PENDING + 1 & late < 1
         & tag_dist(vsb_commit, open_tag) < TAGS - 2;
end;

ruleset kind: 0..2 do
rule "retire"
  !halted & !wait_special & to_rel.n < QLEN & to_rcm.n + 2 <= QLEN & (kind != 2 | close_room())
  & (kind != 1 | vsb_n + to_rel.n < VSB) & (kind != 2 | !TRIPLE)
==>
begin
  if kind = 1 then
    send(to_rel, M_STORE, open_tag, 0, false);
  endif;
  open_rec := true;
  if kind = 2 then
    ivl_close(true);
    wait_special := true;
    special_tag := (open_tag + TAGS - 1) % TAGS;
  endif;
end;
endruleset;

rule "length or store close"
  open_rec & !halted & to_rcm.n = 0 & close_room()
==>
begin
  ivl_close(false);
end;

-- the special request goes out once its boundary is the target
rule "special request"
  wait_special & special_ok() & to_rel.n < QLEN & rpl_n < RPL
==>
begin
  assert tgt_tag = special_tag "special request before its boundary is the target";
  send(to_rel, M_LOG, special_tag, 0, false);
  wait_special := false;
end;

-- rdd_sig compares the oldest closed interval. The dual build sees only
-- V_EQ (match) and V_MAIN (mismatch). A compare that a freeze will ignore
-- carries no difference, since its outcome cannot matter, and while a core
-- is masked V_MAIN and V_NONE would act exactly as the other trailing core.
ruleset vote: vote_t do
rule "compare"
  sig_n > 0 & to_ivl.n = 0 & (vote = V_EQ | tgt_valid)
  & (TRIPLE | vote = V_EQ | vote = V_MAIN) & !(TRIPLE & frozen & vote != V_EQ)
  & (mask_core = CORE_NONE | vote = V_EQ | vote = V_CHK | vote = V_THIRD)
==>
var before: 0..DRAIN_MAX;
begin
  before := drain_work();
  if TRIPLE then
    send_vote(to_ivl, M_VOTE, sig_q[0], 0, false, vote);
  elsif vote = V_EQ then
    matched[sig_q[0]] := true;
    send(to_ivl, M_CMP_OK, sig_q[0], 0, false);
  else
    send(to_ivl, M_CMP_BAD, sig_q[0], 0, false);
  endif;
  if vote != V_EQ then bad_seen := true; endif;
  for i: 0..PENDING do
    if i + 1 < sig_n then
      sig_q[i] := sig_q[i+1];
    else
      undefine sig_q[i];
    endif;
  endfor;
  undefine sig_q[PENDING+1];
  sig_n := sig_n - 1;
  drain_step(before);
end;
endruleset;

-- rotate every tag so the target tag stays at TAGS-1; states that differ
-- only by a rotation then merge
procedure renorm_chan(var c: chan_t; d: tag_t);
begin
  for i: 0..QLEN-1 do
    if i < c.n then
      if c.q[i].kind = M_STORE | c.q[i].kind = M_COMMIT | c.q[i].kind = M_CMP_OK
         | c.q[i].kind = M_CMP_BAD | c.q[i].kind = M_LOG | c.q[i].kind = M_VOTE then
        c.q[i].tag := (c.q[i].tag + TAGS - d) % TAGS;
      endif;
    endif;
  endfor;
end;

procedure renorm();
var d: tag_t;
    old: array[tag_t] of boolean;
begin
  d := (tgt_tag + 1) % TAGS;
  if d != 0 then
    tgt_tag := TAGS - 1;
    open_tag := (open_tag + TAGS - d) % TAGS;
    for i: 0..PENDING-1 do
      if pend[i].used then pend[i].tag := (pend[i].tag + TAGS - d) % TAGS; endif;
    endfor;
    for i: 0..PENDING+1 do
      if i < sig_n then sig_q[i] := (sig_q[i] + TAGS - d) % TAGS; endif;
    endfor;
    for i: 0..VSB-1 do
      if i < vsb_n then vsb_tag[i] := (vsb_tag[i] + TAGS - d) % TAGS; endif;
    endfor;
    vsb_commit := (vsb_commit + TAGS - d) % TAGS;
    for i: 0..RPL-1 do
      if i < rpl_n then rpl_tag[i] := (rpl_tag[i] + TAGS - d) % TAGS; endif;
    endfor;
    if wait_special then special_tag := (special_tag + TAGS - d) % TAGS; endif;
    renorm_chan(to_ivl, d);
    renorm_chan(to_rel, d);
    old := matched;
    for t: tag_t do
      matched[t] := old[(t + d) % TAGS];
    endfor;
    old := voted_bad;
    for t: tag_t do
      voted_bad[t] := old[(t + d) % TAGS];
    endfor;
  endif;
end;

-- a match pops the oldest interval and moves the target to its checkpoint
procedure ivl_match(t: tag_t);
var e: pend_t;
begin
  if t = pend[0].tag then
    e := pend[0];
    shift_down();
    if e.has_ckpt then
      if tgt_valid then
        send(to_rcm, M_FREE, 0, tgt_ckpt, false);
      endif;
      tgt_valid := true;
      tgt_ckpt := e.ckpt;
      tgt_tag := e.tag;
      tgt_bnd := e.bnd;
      send(to_rel, M_COMMIT, e.tag, 0, false);
      renorm();
    endif;
  endif;
end;

-- rdd_err: the cycle outcome with the masked core left out
function voting(v: vote_t): vote_t;
begin
  if mask_core = CORE_NONE then
    return v;
  elsif v = V_EQ | v = mask_core then
    return V_EQ;
  else
    return V_NONE;
  endif;
end;

-- ghost, from the pairwise compares: is the main copy equal to another voting copy
function main_in_majority(v: vote_t): boolean;
var
  same_chk: boolean;
  same_third: boolean;
begin
  same_chk := v = V_EQ | v = V_THIRD;
  same_third := v = V_EQ | v = V_CHK;
  if mask_core = CORE_CHK then
    return same_third;
  elsif mask_core = CORE_THIRD then
    return same_chk;
  else
    return same_chk | same_third;
  endif;
end;

-- ghost: every interval after the target is suspect
procedure mark_after_target();
begin
  for t: tag_t do
    if tag_dist(tgt_tag, t) >= 1 & tag_dist(tgt_tag, t) <= tag_dist(tgt_tag, open_tag) then
      voted_bad[t] := true;
    endif;
  endfor;
end;

-- rdd_err classification of a vote event
procedure classify(v: vote_t);
begin
  assert v != V_EQ "no event classified";
  bad_seen := true;
  if !rbk_busy then
    rbk_busy := true;
    if v = V_CHK | v = V_THIRD then
      resync := true;
      mask_core := v;
    else
      frozen := true;
    endif;
  elsif resync & !frozen then
    -- only two cores vote, so this is a difference between them
    assert v = V_NONE "outvote while a core is masked";
    frozen := true;
  endif;
end;

-- rdd_ivl receives

rule "ivl receive"
  to_ivl.n > 0 & to_rel.n < QLEN & to_rcm.n < QLEN
==>
var
  m: msg_t;
  v: vote_t;
  before: 0..DRAIN_MAX;
begin
  before := drain_work();
  m := to_ivl.q[0];
  pop_msg(to_ivl);
  switch m.kind
  case M_CMP_OK, M_CMP_BAD:
    if TRIPLE then error "two-way compare in the triple build"; endif;
    if !frozen then
      if !pend[0].used then error "compare with no pending interval"; endif;
      if tag_dist(m.tag, pend[0].tag) >= PENDING + 2 then error "compare outside the oldest interval"; endif;
      if m.kind = M_CMP_BAD then
        frozen := true;
        rbk_busy := true;
      else
        ivl_match(m.tag);
      endif;
    endif;
  case M_VOTE:
    if !TRIPLE then error "three-way compare in the dual build"; endif;
    if !main_in_majority(m.vote) then mark_after_target(); endif;
    if !frozen then
      if !pend[0].used then error "compare with no pending interval"; endif;
      if tag_dist(m.tag, pend[0].tag) >= PENDING + 2 then error "compare outside the oldest interval"; endif;
      v := voting(m.vote);

      -- match first, then classify
      if v = V_EQ | v = V_CHK | v = V_THIRD then
        matched[m.tag] := true;
        ivl_match(m.tag);
      endif;
      if v != V_EQ then
        classify(v);
      endif;
    endif;
  case M_FREED:
    if freed_owed = 0 then error "unexpected FREED"; endif;
    freed_owed := freed_owed - 1;
    if freed_owed = 0 then victim_wait := false; endif;
  else
    error "unexpected message at rdd_ivl";
  endswitch;
  drain_step(before);
end;

-- rdd_cmp output vote of one cycle, any group. After the last halt
-- acknowledge a difference is uncorrectable, which the model leaves out.
ruleset vote: V_CHK..V_NONE do
rule "output vote"
  TRIPLE & tgt_valid & !halted & voting(vote) != V_EQ & (!rbk_busy | (resync & !frozen))
==>
begin
  if !main_in_majority(vote) then mark_after_target(); endif;
  classify(voting(vote));
end;
endruleset;

-- rdd_ivl victimization while the pool is short (any time, the pool is not modelled)
rule "victimize"
  !TRIPLE & !victim_wait & !halted & pend[0].used & pend[0].has_ckpt & to_rcm.n < QLEN
  & !(!pend[1].used & !open_rec)
==>
begin
  send(to_rcm, M_FREE, 1, pend[0].ckpt, false);
  victim_wait := true;
  freed_owed := freed_owed + 1;
  if pend[1].used then
    shift_down();
  else
    pend[0].has_ckpt := false;
    undefine pend[0].ckpt;
  endif;
end;

-- rdd_rcm receives

rule "rcm receive"
  to_rcm.n > 0 & to_ivl.n < QLEN
==>
var
  m: msg_t;
  before: 0..DRAIN_MAX;
begin
  before := drain_work();
  m := to_rcm.q[0];
  pop_msg(to_rcm);
  switch m.kind
  case M_SNAP:
    if row_valid[m.ckpt] & !m.reuse then error "snapshot into a row in use"; endif;
    if !row_valid[m.ckpt] & m.reuse then error "reuse of a free row"; endif;
    row_valid[m.ckpt] := true;
  case M_FREE:
    if !row_valid[m.ckpt] then error "free of a free row"; endif;
    row_valid[m.ckpt] := false;
    if m.tag = 1 then
      send(to_ivl, M_FREED, 0, 0, false);
    endif;
  else
    error "unexpected message at rdd_rcm";
  endswitch;
  drain_step(before);
end;

-- rdd_vsb and rdd_rpl receive the same record and commit stream

rule "vsb and rpl receive"
  to_rel.n > 0
==>
var
  m: msg_t;
  before: 0..DRAIN_MAX;
begin
  before := drain_work();
  m := to_rel.q[0];
  pop_msg(to_rel);
  switch m.kind
  case M_STORE:
    -- stores retired before the halt are still on their way and are taken
    vsb_tag[vsb_n] := m.tag;
    vsb_n := vsb_n + 1;
  case M_LOG:
    if rpl_n = RPL then error "log overflow"; endif;
    rpl_tag[rpl_n] := m.tag;
    rpl_n := rpl_n + 1;
  case M_COMMIT:
    if tag_dist(vsb_commit, m.tag) = 0 then error "commit repeated"; endif;
    -- release from the head up to the commit
    while vsb_n > 0 & tag_dist(vsb_commit, vsb_tag[0]) >= 1
          & tag_dist(vsb_commit, vsb_tag[0]) <= tag_dist(vsb_commit, m.tag) do
      assert matched[vsb_tag[0]] "store released before its interval matched";
      assert !voted_bad[vsb_tag[0]] "store released from an interval the main core lost";
      for i: 0..VSB-1 do
        if i + 1 < vsb_n then
          vsb_tag[i] := vsb_tag[i+1];
        else
          undefine vsb_tag[i];
        endif;
      endfor;
      vsb_n := vsb_n - 1;
    endwhile;
    -- a log entry goes once the target passes the interval after its boundary
    if rpl_n > 0 & tag_dist(vsb_commit, rpl_tag[0]) < tag_dist(vsb_commit, m.tag) then
      undefine rpl_tag[0];
      rpl_n := 0;
    endif;
    vsb_commit := m.tag;
  case M_DISCARD:
    for i: 0..VSB-1 do
      if i < vsb_n then
        assert tag_dist(vsb_commit, vsb_tag[i]) >= 1 "verified store discarded";
      endif;
      undefine vsb_tag[i];
    endfor;
    vsb_n := 0;
  else
    error "unexpected message at rdd_vsb or rdd_rpl";
  endswitch;
  drain_step(before);
end;

-- rdd_rbk: halt, wait for the pipeline to settle, discard, resume

-- A resynchronization makes its close with the halt. The records carry no
-- flags here, so the newest record is taken as continued or not at the halt.
-- Continued means no close, and the target stays where the drain leaves it.
ruleset cont: boolean do
rule "rbk halt"
  rbk_busy & !halted & (!resync | to_rcm.n + 2 <= QLEN)
  & (!cont | (resync & !frozen & open_rec))
==>
begin
  halted := true;
  if cont then
    resync_cont := true;
  elsif resync & !frozen & open_rec then
    ivl_close(false);
  endif;
end;
endruleset;

procedure rbk_restore();
begin
  for i: 0..PENDING-1 do
    if pend[i].used & pend[i].has_ckpt then
      send(to_rcm, M_FREE, 0, pend[i].ckpt, false);
    endif;
    undefine pend[i];
    pend[i].used := false;
  endfor;
  send(to_rel, M_DISCARD, 0, 0, false);
  for i: 0..PENDING+1 do
    undefine sig_q[i];
  endfor;
  sig_n := 0;
  open_tag := (tgt_tag + 1) % TAGS;
  open_rec := false;
  frozen := false;
  late := 0;
  bad_seen := false;
  rbk_busy := false;
  halted := false;
  wait_special := false;
  undefine special_tag;
  resync := false;
  resync_cont := false;
  mask_core := CORE_NONE;
  for t: tag_t do voted_bad[t] := false; endfor;
end;

rule "rbk discard"
  halted & !resync & to_ivl.n = 0 & to_rcm.n = 0 & to_rel.n < QLEN
  & !victim_wait
==>
begin
  rbk_restore();
end;

-- the restore of a resynchronization waits for the compare of its close
rule "rbk restore after resynchronization"
  halted & resync & sig_n = 0 & to_ivl.n = 0 & to_rcm.n = 0 & to_rel.n < QLEN
  & !victim_wait
==>
begin
  if !frozen then
    assert pend_count() = 0 "interval still pending after the drain";
    if !resync_cont then
      assert !open_rec & tgt_tag = (open_tag + TAGS - 1) % TAGS
        "resynchronization target short of the last retired record";
    endif;
  endif;
  for i: 0..PENDING-1 do
    assert !(pend[i].used & matched[pend[i].tag]) "matched interval discarded";
  endfor;
  rbk_restore();
end;

startstate
begin
  undefine to_ivl; to_ivl.n := 0;
  undefine to_rcm; to_rcm.n := 0;
  undefine to_rel; to_rel.n := 0;
  open_rec := false;
  open_tag := 0;
  for i: 0..PENDING-1 do
    undefine pend[i];
    pend[i].used := false;
  endfor;
  tgt_valid := false;
  undefine tgt_ckpt;
  tgt_tag := TAGS - 1;
  tgt_bnd := false;
  frozen := false;
  late := 0;
  bad_seen := false;
  freed_owed := 0;
  victim_wait := false;
  sig_n := 0;
  undefine sig_q;
  for k: ckpt_t do row_valid[k] := false; endfor;
  vsb_n := 0;
  undefine vsb_tag;
  vsb_commit := TAGS - 1;
  rpl_n := 0;
  undefine rpl_tag;
  rbk_busy := false;
  halted := false;
  wait_special := false;
  undefine special_tag;
  resync := false;
  resync_cont := false;
  mask_core := CORE_NONE;
  for t: tag_t do matched[t] := false; endfor;
  for t: tag_t do voted_bad[t] := false; endfor;
end;

invariant "row state differs between rdd_ivl and rdd_rcm"
  (to_rcm.n = 0) -> forall k: ckpt_t do row_valid[k] = ckpt_in_use(k) endforall;

invariant "mask outside a resynchronization"
  (mask_core != CORE_NONE) = resync;
