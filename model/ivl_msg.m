-- Message model of the interval, release, victimization and rollback protocol
-- between rdd_ivl, rdd_rcm, rdd_vsb, rdd_rpl and rdd_rbk, of the triple
-- build's votes and resynchronization, and of split mode and its switches.

const
  -- model/Makefile builds ivl_triple from this file with TRIPLE set. The
  -- triple variant has no victims and no boundary records, which keeps it
  -- inside the five minutes.
  TRIPLE: false;

  -- model/Makefile builds ivl_split from this file with SPLIT set. That
  -- variant adds the fabric and the checker core's own traffic, and leaves
  -- out the rows of rdd_rcm and the channel to rdd_vsb and rdd_rpl.
  SPLIT: false;

  PENDING: 2;
  CKPTS: 3;
  TAGS: 8;
  QLEN: 2;
  VSB: SPLIT ? 2 : 1;
  HALF: VSB / 2;
  RPL: 1;
  WMAX: 1;
  VICTIMS: !TRIPLE;
  ROWS: !SPLIT;
  REL_CHAN: !SPLIT;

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

  -- split mode: the two cores as fabric agents
  MAIN: 0;
  CHK: 1;

  -- switch in progress
  SW_NONE: 0;
  SW_TO_SPLIT: 1;
  SW_TO_LOCK: 2;

  -- checker special request
  CREQ_NONE: 0;
  CREQ_WAIT: 1;
  CREQ_OUT: 2;
  CREQ_DROP: 3;

  -- invalidation masks
  INV_NONE: 0;
  INV_MAIN: 1;
  INV_CHK: 2;

type
  ckpt_t: 0..CKPTS-1;
  tag_t: 0..TAGS-1;
  kind_t: 0..10;
  vote_t: 0..4;
  core_t: 0..2;
  side_t: 0..1;
  slot_t: 0..VSB-1;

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

  -- seq is a ghost: the place of the store in its core's program order,
  -- counted from the oldest store of that core still in the buffer
  entry_t: record
    valid: boolean;
    chk: boolean;
    seq: 0..VSB-1;
    tag: tag_t;
    ok: boolean;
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

  -- rdd_vsb: one ring in lockstep, two halves in split mode
  buf: array[slot_t] of entry_t;
  mq_head: slot_t;
  mq_n: 0..VSB;
  cq_head: slot_t;
  cq_n: 0..VSB;
  cq_open: boolean;
  vsb_commit: tag_t;

  -- rdd_rpl
  rpl_n: 0..RPL;
  rpl_tag: array[0..RPL-1] of tag_t;
  rpl_resp: boolean;

  -- rdd_rbk and the core
  rbk_busy: boolean;
  halted: boolean;
  wait_special: boolean;
  special_tag: tag_t;
  special_sent: boolean;

  -- triple build: recovery kind and the masked core
  resync: boolean;
  resync_cont: boolean;
  mask_core: core_t;

  -- ghost: compare result of each tag since it was last closed
  matched: array[tag_t] of boolean;

  -- ghost: after the target when the main core lost a vote
  voted_bad: array[tag_t] of boolean;

  -- split mode and the switches
  split_mode: boolean;
  sw: 0..2;
  sw_drain: boolean;
  sw_req: boolean;
  uncorr: boolean;
  uncorr_req: boolean;

  -- checker core in split mode
  creq: 0..3;

  -- fabric: write responses owed per core, the offered invalidation, and
  -- the invalidation FIFO of each core (one entry)
  wr_out: array[side_t] of 0..WMAX;
  inv_offer: 0..2;
  inv_hold: boolean;
  inv_q: array[side_t] of boolean;

  -- ghost: the special request just after the target has reached the fabric
  sent_at_tgt: boolean;

  -- ghost: a victim dropped the checkpoint of the newest close
  last_dropped: boolean;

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

-- rdd_rcm rows, left out of the split variant
procedure send_row(k: kind_t; t: tag_t; ck: ckpt_t; r: boolean);
begin
  if ROWS then send(to_rcm, k, t, ck, r); endif;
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

-- store buffer queues

-- The main queue spans the ring in lockstep and the low half in split mode,
-- the checker queue the high half. A pointer steps to the base only from the
-- last entry of its region, as in the RTL, so a pointer left outside its
-- region runs on into the other half.
function q_base(chkq: boolean): slot_t;
begin
  if chkq & split_mode then return HALF; else return 0; endif;
end;

function q_last(chkq: boolean): slot_t;
begin
  if split_mode & !chkq then return HALF - 1; else return VSB - 1; endif;
end;

function q_next(p: slot_t; chkq: boolean): slot_t;
begin
  if p = q_last(chkq) then return q_base(chkq); else return (p + 1) % VSB; endif;
end;

function q_at(h: slot_t; k: 0..VSB; chkq: boolean): slot_t;
var p: slot_t;
begin
  p := h;
  for i: 0..VSB-1 do
    if i < k then p := q_next(p, chkq); endif;
  endfor;
  return p;
end;

function main_room(): 0..VSB;
begin
  if split_mode then return HALF; else return VSB; endif;
end;

-- ghost: stores of one core in the buffer, found by content, not by pointer
function live_stores(chkq: boolean): 0..VSB;
var n: 0..VSB;
begin
  n := 0;
  for i: slot_t do
    if buf[i].valid then
      if buf[i].chk = chkq then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

procedure clear_entry(i: slot_t);
begin
  undefine buf[i];
  buf[i].valid := false;
end;

-- Outside a switch the lockstep ring is kept rotated to start at its base,
-- so that rotations of one ring merge. A switch keeps the real position.
procedure ring_canon();
var old: array[slot_t] of entry_t;
begin
  if SPLIT & !split_mode & sw = SW_NONE & mq_head != 0 then
    old := buf;
    for i: slot_t do
      buf[i] := old[(i + mq_head) % VSB];
    endfor;
    mq_head := 0;
  endif;
end;

procedure q_push(chkq: boolean; t: tag_t);
var i: slot_t;
begin
  if chkq then
    i := q_at(cq_head, cq_n, true);
  else
    i := q_at(mq_head, mq_n, false);
  endif;
  assert !buf[i].valid "store overwrites a live entry";
  buf[i].seq := live_stores(chkq);
  buf[i].valid := true;
  buf[i].chk := chkq;
  buf[i].ok := false;
  if chkq then
    cq_n := cq_n + 1;
  else
    buf[i].tag := t;
    mq_n := mq_n + 1;
  endif;
  ring_canon();
end;

-- release the head of a queue to the fabric
procedure q_release(chkq: boolean);
var i: slot_t;
begin
  if chkq then i := cq_head; else i := mq_head; endif;
  assert buf[i].valid "store released twice";
  assert buf[i].chk = chkq "store released from the other core's half";
  assert buf[i].seq = 0 "store released out of program order";
  -- the split variant checks the match when the commit marks the entry
  if !chkq then
    if SPLIT then
      assert buf[i].ok "store released before its interval matched";
    else
      assert matched[buf[i].tag] "store released before its interval matched";
      assert !voted_bad[buf[i].tag] "store released from an interval the main core lost";
    endif;
  endif;
  clear_entry(i);
  for j: slot_t do
    if buf[j].valid then
      if buf[j].chk = chkq then
        assert buf[j].seq > 0 "two stores at one place in program order";
        buf[j].seq := buf[j].seq - 1;
      endif;
    endif;
  endfor;
  if chkq then
    cq_head := q_next(cq_head, true);
    cq_n := cq_n - 1;
  else
    mq_head := q_next(mq_head, false);
    mq_n := mq_n - 1;
  endif;
  if SPLIT then
    if chkq then
      wr_out[CHK] := wr_out[CHK] + 1;
    else
      wr_out[MAIN] := wr_out[MAIN] + 1;
    endif;
  endif;
  ring_canon();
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

procedure vsb_commit_to(t: tag_t);
begin
  if tag_dist(vsb_commit, t) = 0 then error "commit repeated"; endif;
  if SPLIT then
    -- Mark them verified, and the release side takes them from the head
    -- later. A verified entry can outlive its tag, which a later close reuses.
    for j: slot_t do
      if buf[j].valid then
        if !buf[j].chk & !buf[j].ok & tag_dist(vsb_commit, buf[j].tag) >= 1
           & tag_dist(vsb_commit, buf[j].tag) <= tag_dist(vsb_commit, t) then
          assert matched[buf[j].tag] "store verified before its interval matched";
          buf[j].ok := true;
        endif;
      endif;
    endfor;
  else
    -- release from the head up to the commit
    while mq_n > 0 & tag_dist(vsb_commit, buf[mq_head].tag) >= 1
          & tag_dist(vsb_commit, buf[mq_head].tag) <= tag_dist(vsb_commit, t) do
      q_release(false);
    endwhile;
  endif;

  -- a log entry goes once the target passes the interval after its boundary
  if rpl_n > 0 & tag_dist(vsb_commit, rpl_tag[0]) < tag_dist(vsb_commit, t) then
    assert !SPLIT | rpl_resp "log entry freed before its response";
    undefine rpl_tag[0];
    rpl_resp := false;
    rpl_n := 0;
  endif;
  vsb_commit := t;
end;

-- from the tail, so verified entries stay and keep draining
procedure vsb_discard();
var i: slot_t;
begin
  while mq_n > 0 & !buf[q_at(mq_head, mq_n - 1, false)].ok do
    i := q_at(mq_head, mq_n - 1, false);
    assert tag_dist(vsb_commit, buf[i].tag) >= 1 "verified store discarded";
    clear_entry(i);
    mq_n := mq_n - 1;
  endwhile;
  ring_canon();
end;

procedure shift_down();
begin
  for i: 0..PENDING-2 do
    pend[i] := pend[i+1];
  endfor;
  undefine pend[PENDING-1];
  pend[PENDING-1].used := false;
end;

-- every store of the main core before the request has its write response,
-- in the split variant, where stores land as they retire
function main_stores_done(): boolean;
begin
  return mq_n = 0 & wr_out[MAIN] = 0;
end;

function special_ok(): boolean;
begin
  return tgt_valid & tgt_bnd & pend_count() = 0 & !open_rec & !frozen
         & (!SPLIT | main_stores_done());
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
      send_row(M_FREE, 0, reuse_k, false);
    else
      k := reuse_k;
    endif;
  endif;
  send_row(M_SNAP, 0, k, reuse & !found);
  e.used := true;
  e.has_ckpt := true;
  -- without rows a row number means nothing, and one value merges the states
  if !ROWS then k := 0; endif;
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
  last_dropped := false;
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
  & (kind != 1 | mq_n + to_rel.n < main_room()) & (kind != 2 | !TRIPLE)
==>
begin
  if kind = 1 then
    if REL_CHAN then
      send(to_rel, M_STORE, open_tag, 0, false);
    else
      q_push(false, open_tag);
    endif;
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

-- The special request goes out once its boundary is the target. In the split
-- variant rdd_rpl logs it as it goes out, a request that finds its own entry
-- is answered from the log, and the core waits for the answer.
rule "special request"
  wait_special & !special_sent & !halted & special_ok()
  & (SPLIT | (to_rel.n < QLEN & rpl_n < RPL))
  & (!SPLIT | rpl_n = 0 | rpl_tag[0] = special_tag)
==>
begin
  assert tgt_tag = special_tag "special request before its boundary is the target";
  if SPLIT then
    if rpl_n = 0 then
      assert !sent_at_tgt "logged request reaches the fabric twice";
      rpl_tag[0] := special_tag;
      rpl_resp := false;
      rpl_n := 1;
      sent_at_tgt := true;
    endif;
    special_sent := true;
  else
    send(to_rel, M_LOG, special_tag, 0, false);
    wait_special := false;
  endif;
end;

-- the answer, from the fabric or the log
rule "special answer"
  SPLIT & wait_special & special_sent & !halted & rpl_n > 0 & rpl_resp
==>
begin
  assert rpl_tag[0] = special_tag "answer from another request's entry";
  wait_special := false;
  special_sent := false;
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
  & !(split_mode & vote != V_EQ)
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
    for i: slot_t do
      if buf[i].valid then
        if !buf[i].chk then buf[i].tag := (buf[i].tag + TAGS - d) % TAGS; endif;
      endif;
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

  -- the split variant forgets the compares of tags the target has passed
  if SPLIT then
    for t: tag_t do
      if tag_dist(tgt_tag, t) = 0 | tag_dist(tgt_tag, t) >= tag_dist(tgt_tag, open_tag) then
        matched[t] := false;
      endif;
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
        send_row(M_FREE, 0, tgt_ckpt, false);
      endif;
      tgt_valid := true;
      tgt_ckpt := e.ckpt;
      tgt_tag := e.tag;
      tgt_bnd := e.bnd;
      sent_at_tgt := false;
      if REL_CHAN then
        send(to_rel, M_COMMIT, e.tag, 0, false);
      else
        vsb_commit_to(e.tag);
      endif;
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
  VICTIMS & !victim_wait & !halted & pend[0].used & pend[0].has_ckpt & to_rcm.n < QLEN
  & !(!pend[1].used & !open_rec)
==>
begin
  send_row(M_FREE, 1, pend[0].ckpt, false);
  if ROWS then
    victim_wait := true;
    freed_owed := freed_owed + 1;
  endif;
  if pend[1].used then
    shift_down();
  else
    pend[0].has_ckpt := false;
    undefine pend[0].ckpt;
    if SPLIT then last_dropped := true; endif;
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
    q_push(false, m.tag);
  case M_LOG:
    if rpl_n = RPL then error "log overflow"; endif;
    rpl_tag[rpl_n] := m.tag;
    rpl_n := rpl_n + 1;
  case M_COMMIT:
    vsb_commit_to(m.tag);
  case M_DISCARD:
    vsb_discard();
  else
    error "unexpected message at rdd_vsb or rdd_rpl";
  endswitch;
  drain_step(before);
end;

-- main half release, one entry at a time once committed
rule "vsb release"
  SPLIT & !uncorr & mq_n > 0 & wr_out[MAIN] < WMAX
  & (isundefined(buf[mq_head].ok) | buf[mq_head].ok)
==>
begin
  q_release(false);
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

-- A switch keeps the cores halted after the restore until its mode change.
-- A main core restored to a boundary issues that boundary's special request
-- first, so in the split variant it waits for it again.
procedure rbk_restore(resume: boolean);
begin
  for i: 0..PENDING-1 do
    if pend[i].used & pend[i].has_ckpt then
      send_row(M_FREE, 0, pend[i].ckpt, false);
    endif;
    undefine pend[i];
    pend[i].used := false;
  endfor;
  if REL_CHAN then
    send(to_rel, M_DISCARD, 0, 0, false);
  else
    vsb_discard();
  endif;
  for i: 0..PENDING+1 do
    undefine sig_q[i];
  endfor;
  sig_n := 0;
  open_tag := (tgt_tag + 1) % TAGS;
  open_rec := false;
  frozen := false;
  late := 0;
  bad_seen := false;
  if resume then
    rbk_busy := false;
    halted := false;
  endif;
  wait_special := false;
  undefine special_tag;
  special_sent := false;
  if SPLIT & tgt_bnd then
    wait_special := true;
    special_tag := tgt_tag;
  endif;
  resync := false;
  resync_cont := false;
  mask_core := CORE_NONE;
  for t: tag_t do voted_bad[t] := false; endfor;
  if SPLIT then
    for t: tag_t do matched[t] := false; endfor;
    last_dropped := false;
  endif;
end;

rule "rbk discard"
  halted & !resync & sw = SW_NONE & !uncorr & to_ivl.n = 0 & to_rcm.n = 0 & to_rel.n < QLEN
  & !victim_wait
==>
begin
  rbk_restore(true);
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
  rbk_restore(true);
end;

-- split mode switches

-- Both directions halt the pair at once and leave every pending interval to
-- resolve. In split mode a core may halt with invalidations in its FIFO.
procedure switch_start(full_main: boolean; full_chk: boolean);
begin
  if split_mode then sw := SW_TO_LOCK; else sw := SW_TO_SPLIT; endif;
  rbk_busy := true;
  halted := true;
  inv_q[MAIN] := full_main;
  inv_q[CHK] := full_chk;
  if split_mode then
    cq_open := false;
    if creq = CREQ_WAIT then
      creq := CREQ_NONE;
    elsif creq = CREQ_OUT then
      creq := CREQ_DROP;
    endif;
  endif;
end;

-- Each term implies that a rule of the blocks or the fabric is enabled. A
-- switch or an uncorrectable event starts only then, so that neither can be
-- the only way out of a stuck state and hide it.
function busy(): boolean;
begin
  return (!halted & !wait_special & to_rel.n < QLEN & to_rcm.n + 2 <= QLEN)
         | (sig_n > 0 & to_ivl.n = 0)
         | (to_ivl.n > 0 & to_rel.n < QLEN & to_rcm.n < QLEN)
         | ((wr_out[MAIN] > 0 | wr_out[CHK] > 0) & !inv_hold)
         | (rpl_n > 0 & !rpl_resp)
         | (wait_special & special_sent & !halted & rpl_n > 0 & rpl_resp)
         | creq = CREQ_OUT | creq = CREQ_DROP
         | (split_mode & !halted & creq = CREQ_NONE);
end;

-- Software writes the mode request. It waits while a rollback runs and is
-- dropped while the pair is uncorrectable, where the model lets software
-- write it once so that the dropped request does not loop. A request with
-- no target fails at once and is left out.
ruleset full_main: boolean; full_chk: boolean do
rule "mode request"
  SPLIT & !sw_req & sw = SW_NONE & (tgt_valid | uncorr) & !(uncorr & uncorr_req)
  & (uncorr | rbk_busy | busy())
  & ((split_mode & !rbk_busy) | (!full_main & !full_chk))
==>
begin
  if uncorr then
    uncorr_req := true;
  elsif rbk_busy then
    sw_req := true;
  else
    switch_start(full_main, full_chk);
  endif;
end;
endruleset;

rule "mode request dropped"
  SPLIT & sw_req & uncorr
==>
begin
  sw_req := false;
end;

rule "switch start after the rollback"
  SPLIT & sw_req & !uncorr & !rbk_busy
==>
begin
  sw_req := false;
  switch_start(false, false);
end;

-- Every pending result is in (a mismatch among them only freezes). The switch
-- back also waits for the answer of every outstanding core request.
rule "switch restore"
  SPLIT & sw != SW_NONE & !sw_drain & sig_n = 0 & to_ivl.n = 0 & to_rcm.n = 0
  & to_rel.n < QLEN & !victim_wait
  & (sw = SW_TO_SPLIT | (creq = CREQ_NONE & (rpl_n = 0 | rpl_resp)))
==>
begin
  -- the last close, unless a victim took its checkpoint
  if sw = SW_TO_LOCK then
    assert pend_count() = 0 & (tgt_tag = (open_tag + TAGS - 1) % TAGS | last_dropped)
      "switch back restores short of the main core's newest checkpoint";
  endif;
  rbk_restore(false);
  sw_drain := true;
end;

-- the mode changes only with the buffer empty and every write response in
rule "mode change"
  SPLIT & sw_drain & to_rel.n = 0 & mq_n = 0 & cq_n = 0
  & wr_out[MAIN] = 0 & wr_out[CHK] = 0 & creq = CREQ_NONE & !inv_q[MAIN] & !inv_q[CHK]
==>
begin
  assert !uncorr "mode change after uncorrectable";
  for i: slot_t do
    assert !buf[i].valid "store lost at the mode change";
  endfor;
  assert !inv_q[MAIN] & !inv_q[CHK] & inv_offer = INV_NONE "invalidation kept across the mode change";
  split_mode := !split_mode;
  mq_head := 0;
  cq_head := HALF;
  cq_open := false;
  sw := SW_NONE;
  sw_drain := false;
  rbk_busy := false;
  halted := false;
end;

-- checker core in split mode

rule "checker store"
  SPLIT & split_mode & !halted & creq = CREQ_NONE & cq_n < HALF
==>
begin
  q_push(true, 0);
  cq_open := true;
end;

-- a boundary record closes the tail
rule "checker boundary"
  SPLIT & split_mode & !halted & creq = CREQ_NONE
==>
begin
  cq_open := false;
  creq := CREQ_WAIT;
end;

-- not logged, after every older store of the checker has its write response
rule "checker special request"
  SPLIT & split_mode & !halted & creq = CREQ_WAIT & cq_n = 0 & wr_out[CHK] = 0
==>
begin
  creq := CREQ_OUT;
end;

-- the tail closes as soon as the release side could take it
rule "checker tail close"
  SPLIT & cq_open & cq_n = 1
==>
begin
  cq_open := false;
end;

rule "checker release"
  SPLIT & !uncorr & cq_n > 0 & !(cq_open & cq_n = 1) & wr_out[CHK] < WMAX
==>
begin
  q_release(true);
end;

-- fabric

ruleset c: side_t do
rule "write response"
  SPLIT & wr_out[c] > 0 & !inv_hold
==>
begin
  wr_out[c] := wr_out[c] - 1;
end;
endruleset;

rule "main read response"
  SPLIT & rpl_n > 0 & !rpl_resp
==>
begin
  rpl_resp := true;
end;

-- the checker takes its answer, or it is dropped after the halt
rule "checker read response"
  SPLIT & (creq = CREQ_OUT | creq = CREQ_DROP)
==>
begin
  if !split_mode then error "checker response in lockstep"; endif;
  creq := CREQ_NONE;
end;

-- While the pair is halted in split mode, the fabric may hold every write
-- response until a core takes an invalidation. Running cores take theirs, so
-- elsewhere invalidations only delay and are left out.
ruleset c: side_t do
rule "fabric holds for an invalidation"
  SPLIT & split_mode & halted & inv_offer = INV_NONE & wr_out[1 - c] > 0
==>
begin
  if c = MAIN then inv_offer := INV_MAIN; else inv_offer := INV_CHK; endif;
  inv_hold := true;
end;
endruleset;

-- while halted for a switch, or uncorrectable, a core's invalidations are dropped
function inv_drop(): boolean;
begin
  return sw != SW_NONE | uncorr;
end;

function inv_to(c: side_t): boolean;
begin
  if c = MAIN then return inv_offer = INV_MAIN; else return inv_offer = INV_CHK; endif;
end;

rule "block takes invalidation"
  SPLIT & inv_offer != INV_NONE
  & (inv_drop() | ((!inv_to(MAIN) | !inv_q[MAIN]) & (!inv_to(CHK) | !inv_q[CHK])))
==>
begin
  if !inv_drop() then
    for c: side_t do
      if inv_to(c) then inv_q[c] := true; endif;
    endfor;
  endif;
  inv_offer := INV_NONE;
  inv_hold := false;
end;

ruleset c: side_t do
rule "invalidation FIFO emptied"
  SPLIT & inv_q[c] & inv_drop()
==>
begin
  inv_q[c] := false;
end;
endruleset;

-- uncorrectable and reset

procedure init_state();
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
  for i: slot_t do clear_entry(i); endfor;
  mq_head := 0;
  mq_n := 0;
  cq_head := HALF;
  cq_n := 0;
  cq_open := false;
  vsb_commit := TAGS - 1;
  rpl_n := 0;
  undefine rpl_tag;
  rpl_resp := false;
  rbk_busy := false;
  halted := false;
  wait_special := false;
  undefine special_tag;
  special_sent := false;
  resync := false;
  resync_cont := false;
  mask_core := CORE_NONE;
  for t: tag_t do matched[t] := false; endfor;
  for t: tag_t do voted_bad[t] := false; endfor;
  split_mode := false;
  sw := SW_NONE;
  sw_drain := false;
  sw_req := false;
  uncorr := false;
  uncorr_req := false;
  creq := CREQ_NONE;
  for c: side_t do
    wr_out[c] := 0;
    inv_q[c] := false;
  endfor;
  inv_offer := INV_NONE;
  inv_hold := false;
  sent_at_tgt := false;
  last_dropped := false;
end;

-- Any uncorrectable event (escalation, a double-bit error, a missing
-- acknowledge). Both cores halt until reset and nothing is released, so the
-- model keeps only the mode, the request register and what the fabric owes.
ruleset full_main: boolean; full_chk: boolean do
rule "uncorrectable"
  SPLIT & !uncorr & busy() & (split_mode | (!full_main & !full_chk))
==>
var
  mode: boolean;
  req: boolean;
  writes: array[side_t] of 0..WMAX;
  offer: 0..2;
  hold: boolean;
  chk_out: boolean;
  main_out: boolean;
begin
  mode := split_mode;
  req := sw_req;
  writes := wr_out;
  offer := inv_offer;
  hold := inv_hold;
  chk_out := creq = CREQ_OUT | creq = CREQ_DROP;
  main_out := rpl_n > 0 & !rpl_resp;
  init_state();
  split_mode := mode;
  sw_req := req;
  wr_out := writes;
  inv_offer := offer;
  inv_hold := hold;
  if chk_out then creq := CREQ_DROP; endif;
  if main_out then
    rpl_n := 1;
    rpl_tag[0] := 0;
    rpl_resp := false;
  endif;
  inv_q[MAIN] := full_main;
  inv_q[CHK] := full_chk;
  uncorr := true;
  rbk_busy := true;
  halted := true;
end;
endruleset;

-- reset while the fabric port is idle
rule "reset"
  SPLIT & uncorr & !sw_req & wr_out[MAIN] = 0 & wr_out[CHK] = 0 & creq = CREQ_NONE
  & (rpl_n = 0 | rpl_resp)
==>
begin
  init_state();
end;

startstate
begin
  init_state();
end;

invariant "row state differs between rdd_ivl and rdd_rcm"
  (ROWS & to_rcm.n = 0) -> forall k: ckpt_t do row_valid[k] = ckpt_in_use(k) endforall;

invariant "mask outside a resynchronization"
  (mask_core != CORE_NONE) = resync;

invariant "switch while uncorrectable"
  uncorr -> sw = SW_NONE;
