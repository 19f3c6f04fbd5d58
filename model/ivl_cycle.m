-- Cycle model of the rdd_ivl pipeline: close decision, pending intervals,
-- target, victimization, and the slot and store state it drives.

const
  PENDING: 2;
  CKPTS: 3;
  TAGS: 8;
  LEN: 2;
  STORES: 2;
  ENTRIES: 1;
  SLOTS: 5;
  SHORT_BELOW: 3;
  READY_MIN: 2;
  SETTLE: 1;
  IDLE: 1;
  VSB: 2;
  HALT_DELAY: 1;
  VICTIM_SPAN: 2;
  -- Ready has no register stage here, so fewer closes follow its fall and
  -- the tag room is three tags wider than the RTL's 2^RDD_TAG_W - 7.
  ROOM_SPAN: TAGS - 4;
  LEAD_MAX: TAGS - 2;

  -- record kinds on one lane
  K_NONE: 0;
  K_W0: 1;
  K_CONT: 2;
  K_ST0: 3;
  K_ST1: 4;
  K_BND: 5;

type
  ckpt_t: 0..CKPTS-1;
  tag_t: 0..TAGS-1;
  slot_t: 0..SLOTS-1;
  entry_t: 0..ENTRIES-1;
  kind_t: 0..5;
  map_t: array[entry_t] of slot_t;

  pend_t: record
    used: boolean;
    has_ckpt: boolean;
    ckpt: ckpt_t;
    tag: tag_t;
    instr: boolean;
    stores: boolean;
    bnd: boolean;
  end;

  row_t: record
    valid: boolean;
    map: map_t;
  end;

  store_t: record
    used: boolean;
    tag: tag_t;
    gran: 0..1;
    matched: boolean;
  end;

  flight_t: record
    valid: boolean;
    tag: tag_t;
  end;

var
  -- open interval
  cnt: 0..LEN;
  st: 0..STORES;
  last_st: boolean;
  last_gran: 0..1;
  open_rec: boolean;
  open_tag: tag_t;
  mid_instr_q: boolean;

  -- merged part after the newest checkpoint
  merged_rec: boolean;
  merged_stores: boolean;
  merged_instr: boolean;

  -- pending intervals, oldest first
  pend: array[0..PENDING-1] of pend_t;

  -- target
  tgt_valid: boolean;
  tgt_ckpt: ckpt_t;
  tgt_tag: tag_t;
  tgt_bnd: boolean;

  freeze: boolean;
  settle: 0..SETTLE;
  idle: 0..IDLE;
  special_ok: boolean;

  -- closes on their way to the compare
  sig1: flight_t;
  sig2: flight_t;

  -- checkpoint rows and live map
  rows: array[ckpt_t] of row_t;
  live: map_t;
  short2: boolean;

  -- store buffer
  vsb: array[0..VSB-1] of store_t;

  -- core
  mid_instr: boolean;
  read_wait: boolean;
  read_gran: 0..1;
  wfi: boolean;
  wait_special: boolean;
  special_tag: tag_t;
  halt_cnt: 0..HALT_DELAY;
  halted: boolean;

  -- set by a checkpoint taken inside an instruction
  split_close: boolean;

-- helpers

function pend_count(): 0..PENDING;
var n: 0..PENDING;
begin
  n := 0;
  for i: 0..PENDING-1 do
    if pend[i].used then n := n + 1; endif;
  endfor;
  return n;
end;

function slot_referenced(s: slot_t): boolean;
begin
  for e: entry_t do
    if live[e] = s then return true; endif;
  endfor;
  for k: ckpt_t do
    if rows[k].valid then
      for e: entry_t do
        if rows[k].map[e] = s then return true; endif;
      endfor;
    endif;
  endfor;
  return false;
end;

function free_slots(): 0..SLOTS;
var n: 0..SLOTS;
begin
  n := 0;
  for s: slot_t do
    if !slot_referenced(s) then n := n + 1; endif;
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

function tag_room(): boolean;
begin
  return tag_dist(tgt_tag, open_tag) <= ROOM_SPAN;
end;

-- slot write from a retired record
procedure write_entry(e: entry_t);
var found: boolean;
begin
  found := false;
  for s: slot_t do
    if !found & !slot_referenced(s) then
      live[e] := s;
      found := true;
    endif;
  endfor;
  assert found "slot allocated with none free";
end;

procedure free_row(k: ckpt_t);
begin
  assert rows[k].valid "row freed twice";
  assert !(tgt_valid & tgt_ckpt = k) "target row freed";
  rows[k].valid := false;
  undefine rows[k].map;
end;

procedure snapshot(k: ckpt_t);
begin
  rows[k].valid := true;
  rows[k].map := live;
end;

procedure shift_down();
begin
  for i: 0..PENDING-2 do
    pend[i] := pend[i+1];
  endfor;
  undefine pend[PENDING-1];
  pend[PENDING-1].used := false;
end;

-- store buffer: the tail merges a store of the same granule and interval
procedure vsb_push(tag: tag_t; gran: 0..1; merge: boolean);
var done: boolean;
begin
  if !merge then
    done := false;
    for i: 0..VSB-1 do
      if !done & !vsb[i].used then
        vsb[i].used := true;
        vsb[i].tag := tag;
        vsb[i].gran := gran;
        vsb[i].matched := false;
        done := true;
      endif;
    endfor;
    assert done "store buffer overflow";
  endif;
end;

procedure vsb_mark_matched(tag: tag_t);
begin
  for i: 0..VSB-1 do
    if vsb[i].used & vsb[i].tag = tag then vsb[i].matched := true; endif;
  endfor;
end;

-- release everything from the head up to the commit tag
procedure vsb_release(old_tag: tag_t; commit_tag: tag_t);
var limit: 0..TAGS-1;
begin
  limit := tag_dist(old_tag, commit_tag);
  while vsb[0].used & tag_dist(old_tag, vsb[0].tag) <= limit & vsb[0].tag != old_tag do
    assert vsb[0].matched "store released before its interval matched";
    for i: 0..VSB-2 do
      vsb[i] := vsb[i+1];
    endfor;
    undefine vsb[VSB-1];
    vsb[VSB-1].used := false;
  endwhile;
end;

function vsb_hit(g: 0..1): boolean;
begin
  for i: 0..VSB-1 do
    if vsb[i].used & vsb[i].gran = g then return true; endif;
  endfor;
  return false;
end;

function vsb_free(): 0..VSB;
var n: 0..VSB;
begin
  n := 0;
  for i: 0..VSB-1 do
    if !vsb[i].used then n := n + 1; endif;
  endfor;
  return n;
end;

function is_store(k: kind_t): boolean;
begin
  return k = K_ST0 | k = K_ST1;
end;

function stores_in(k0: kind_t; k1: kind_t): 0..2;
var n: 0..2;
begin
  n := 0;
  if is_store(k0) then n := n + 1; endif;
  if is_store(k1) then n := n + 1; endif;
  return n;
end;

function gran_of(k: kind_t): 0..1;
begin
  if k = K_ST1 then return 1; endif;
  return 0;
end;

-- legal lane pairs for the core contract
function legal(k0: kind_t; k1: kind_t): boolean;
begin
  if k0 = K_NONE & k1 != K_NONE then return false; endif;
  if mid_instr & (k0 = K_CONT | k0 = K_BND | k0 = K_NONE) then
    -- an open instruction must finish, possibly in a later cycle
    if k0 != K_NONE then return false; endif;
  endif;
  if k0 = K_CONT & (k1 = K_CONT | k1 = K_BND) then return false; endif;
  if k0 = K_BND & k1 != K_NONE then return false; endif;
  return true;
end;

procedure renorm(d: tag_t);
begin
  if d != 0 then
    tgt_tag := (tgt_tag + TAGS - d) % TAGS;
    open_tag := (open_tag + TAGS - d) % TAGS;
    for i: 0..PENDING-1 do
      if pend[i].used then pend[i].tag := (pend[i].tag + TAGS - d) % TAGS; endif;
    endfor;
    if sig1.valid then sig1.tag := (sig1.tag + TAGS - d) % TAGS; endif;
    if sig2.valid then sig2.tag := (sig2.tag + TAGS - d) % TAGS; endif;
    for i: 0..VSB-1 do
      if vsb[i].used then vsb[i].tag := (vsb[i].tag + TAGS - d) % TAGS; endif;
    endfor;
    if wait_special then special_tag := (special_tag + TAGS - d) % TAGS; endif;
  endif;
end;

-- one clock cycle

ruleset k0: kind_t; k1: kind_t; match: boolean; rd: 0..2 do
rule "cycle"
  legal(k0, k1)
  & (k0 = K_NONE | (!halted & !wfi & !wait_special
                    -- the last record of an open instruction passes a waiting read
                    & (!read_wait | (mid_instr & k1 = K_NONE))
                    & free_slots() >= READY_MIN & tag_room()
                    & vsb_free() >= stores_in(k0, k1)))
  & (rd = 0 | (k0 = K_NONE & !read_wait & !halted & !wfi & !wait_special))
  & (match | (sig2.valid & tgt_valid & !freeze & !halted))
==>
var
  cmp_v: boolean;
  pop: boolean;
  n_after: 0..PENDING;
  close: 0..3;
  rec: boolean;
  c0: 0..LEN+1;
  s0: 0..STORES+1;
  c1: 0..LEN+1;
  s1: 0..STORES+1;
  lst: boolean;
  lgr: 0..1;
  new0: boolean;
  new1: boolean;
  want0: boolean;
  want1: boolean;
  mo_rec: boolean;
  mo_st: boolean;
  forced: boolean;
  victim: boolean;
  vk: 0..PENDING-1;
  vfound: boolean;
  snap_k: ckpt_t;
  snap_found: boolean;
  reuse: boolean;
  reuse_k: ckpt_t;
  freed: boolean;
  e: pend_t;
  old_tag: tag_t;
  close_tag: tag_t;
  tail_drop: boolean;
begin
  rec := k0 != K_NONE;
  freed := false;
  reuse := false;
  reuse_k := 0;
  snap_k := 0;
  new1 := false;
  c1 := 0;
  s1 := 0;

  -- compare of the oldest pending interval
  cmp_v := sig2.valid & !freeze & !halted;
  pop := false;
  if cmp_v then
    assert pend[0].used "compare with no pending interval";
    assert tag_dist(sig2.tag, pend[0].tag) < TAGS - PENDING "compare out of order";
    if match then
      vsb_mark_matched(sig2.tag);
      pop := sig2.tag = pend[0].tag;
    endif;
  endif;
  n_after := pend_count();
  if pop then n_after := n_after - 1; endif;

  -- close position from the records
  close := 0;
  new0 := is_store(k0) & !(last_st & last_gran = gran_of(k0));
  c0 := cnt;
  s0 := st;
  if k0 = K_W0 | is_store(k0) then c0 := cnt + 1; endif;
  if new0 then s0 := st + 1; endif;
  want0 := rec & k0 != K_CONT & (k0 = K_BND | c0 >= LEN | s0 >= STORES);
  if want0 & !(k1 = K_BND & k0 != K_BND) then
    close := 1;
  elsif k1 != K_NONE then
    lst := last_st;
    lgr := 0;
    if last_st then lgr := last_gran; endif;
    if is_store(k0) then lst := true; lgr := gran_of(k0); endif;
    new1 := is_store(k1) & !(lst & lgr = gran_of(k1));
    c1 := c0;
    s1 := s0;
    if k1 = K_W0 | is_store(k1) then c1 := c0 + 1; endif;
    if new1 then s1 := s0 + 1; endif;
    want1 := k1 != K_CONT & (k1 = K_BND | c1 >= LEN | s1 >= STORES);
    if want1 then close := 2; endif;
  endif;

  -- unmarked closes
  tail_drop := pend[0].used & !pend[0].has_ckpt;
  mo_rec := open_rec | merged_rec | (tail_drop & true);
  mo_st := st > 0 | merged_stores | (tail_drop & pend[0].stores);
  if !rec & !freeze & !halted & mo_rec & !mid_instr_q then
    if (read_wait & vsb_hit(read_gran) & mo_st)
       | (idle = IDLE & mo_st)
       | ((free_slots() < READY_MIN | !tag_room()) & pend_count() = 0) then
      close := 3;
    endif;
  endif;

  -- drops
  forced := close != 0 & n_after = PENDING;
  vfound := false;
  vk := 0;
  for i: 0..PENDING-1 do
    if !vfound & pend[i].used & pend[i].has_ckpt then
      vfound := true;
      vk := i;
    endif;
  endfor;
  victim := close = 0 & !pop & short2 & settle = 0 & vfound
            & !(vk = pend_count() - 1 & !open_rec)
            & tag_dist(tgt_tag, open_tag) <= VICTIM_SPAN;

  -- compare result
  if cmp_v & !match then
    freeze := true;
    halt_cnt := HALT_DELAY;
  endif;
  if pop then
    e := pend[0];
    shift_down();
    if e.has_ckpt then
      old_tag := tgt_tag;
      if tgt_valid then
        reuse := true;
        reuse_k := tgt_ckpt;
        freed := true;
      endif;
      tgt_valid := true;
      tgt_ckpt := e.ckpt;
      tgt_tag := e.tag;
      tgt_bnd := e.bnd;
      vsb_release(old_tag, e.tag);
    else
      merged_rec := merged_rec | true;
      merged_stores := merged_stores | e.stores;
      merged_instr := merged_instr | e.instr;
    endif;
  endif;

  -- forced merge of the two oldest, or victim
  if forced then
    reuse := true;
    reuse_k := pend[0].ckpt;
    freed := true;
    pend[1].instr := pend[1].instr | pend[0].instr;
    pend[1].stores := pend[1].stores | pend[0].stores;
    shift_down();
  endif;
  if victim then
    free_row(pend[vk].ckpt);
    freed := true;
    if vk + 1 < PENDING & pend[vk+1].used then
      pend[vk+1].instr := pend[vk+1].instr | pend[vk].instr;
      pend[vk+1].stores := pend[vk+1].stores | pend[vk].stores;
      shift_down();
    else
      pend[vk].has_ckpt := false;
    endif;
  endif;

  -- r2 effects: writes, stores and the snapshot in lane order
  close_tag := open_tag;
  -- lane 0 needs no slot when lane 1 overwrites its entry in the same interval
  if (k0 = K_W0 | k0 = K_CONT) & !(k1 = K_W0 & close != 1) then write_entry(0); endif;
  if is_store(k0) then vsb_push(open_tag, gran_of(k0), !new0); endif;
  if close = 1 | close = 2 | close = 3 then
    -- choose the row, the released one if no other is free
    snap_found := false;
    for k: ckpt_t do
      if !snap_found & !ckpt_in_use(k) & !rows[k].valid then
        snap_k := k;
        snap_found := true;
      endif;
    endfor;
    if !snap_found then
      assert reuse "no checkpoint row for a close";
      snap_k := reuse_k;
      reuse := false;
    endif;
  endif;
  if reuse then
    free_row(reuse_k);
  endif;
  if close = 1 then
    snapshot(snap_k);
  endif;
  if k1 = K_W0 then write_entry(0); endif;
  if is_store(k1) then
    if close = 1 then
      vsb_push((open_tag + 1) % TAGS, gran_of(k1), false);
    else
      vsb_push(open_tag, gran_of(k1), !new1);
    endif;
  endif;
  if close = 2 | close = 3 then
    snapshot(snap_k);
  endif;

  if (close = 3 & mid_instr) | (close = 1 & k0 = K_CONT) | (close = 2 & k1 = K_CONT) then
    split_close := true;
  endif;

  -- new pending entry
  if close != 0 then
    e.used := true;
    e.has_ckpt := true;
    e.ckpt := snap_k;
    e.tag := open_tag;
    e.instr := merged_instr | cnt > 0 | k0 = K_W0 | is_store(k0)
               | (close != 1 & (k1 = K_W0 | is_store(k1)));
    e.stores := merged_stores | st > 0 | is_store(k0) | (close != 1 & is_store(k1));
    e.bnd := (close = 1 & k0 = K_BND) | (close = 2 & k1 = K_BND);
    merged_rec := false;
    merged_stores := false;
    merged_instr := false;
    if pend[0].used & !pend[0].has_ckpt then
      -- the dropped interval merges into this one
      e.instr := e.instr | pend[0].instr;
      e.stores := e.stores | pend[0].stores;
      pend[0] := e;
    else
      assert pend_count() < PENDING "pending list overflow";
      pend[pend_count()] := e;
    endif;
    sig1.valid := true;
    sig1.tag := open_tag;
    open_tag := (open_tag + 1) % TAGS;
  else
    undefine sig1;
    sig1.valid := false;
  endif;

  -- open interval counters
  if close = 0 then
    if k1 != K_NONE then
      cnt := c1; st := s1;
    else
      cnt := c0; st := s0;
    endif;
    if is_store(k1) then
      last_st := true; last_gran := gran_of(k1);
    elsif is_store(k0) then
      last_st := true; last_gran := gran_of(k0);
    endif;
    open_rec := open_rec | rec;
  elsif close = 1 then
    cnt := 0; st := 0; last_st := false;
    if k1 = K_W0 | is_store(k1) then cnt := 1; endif;
    if is_store(k1) then st := 1; last_st := true; last_gran := gran_of(k1); endif;
    open_rec := k1 != K_NONE;
  else
    cnt := 0; st := 0; last_st := false;
    open_rec := false;
  endif;
  if !last_st then undefine last_gran; endif;

  -- settle, idle, short
  if freed then
    settle := SETTLE;
  elsif settle > 0 then
    settle := settle - 1;
  endif;
  if rec then
    idle := 0;
  elsif idle < IDLE then
    idle := idle + 1;
  endif;
  short2 := free_slots() < SHORT_BELOW;

  -- sig pipeline
  sig2 := sig1;

  -- special request: goes out only from the boundary just before it
  if wait_special & special_ok then
    assert tgt_valid & tgt_bnd & tgt_tag = special_tag "special request before its boundary is the target";
    wait_special := false;
  endif;
  special_ok := tgt_valid & tgt_bnd & pend_count() = 0 & !open_rec & !merged_rec;

  -- newest record continued, in the controller and in the core
  if k1 != K_NONE then
    mid_instr_q := k1 = K_CONT;
  elsif rec then
    mid_instr_q := k0 = K_CONT;
  endif;
  if rec then
    mid_instr := k1 = K_CONT | (k0 = K_CONT & k1 = K_NONE);
  endif;

  -- core side
  if k0 = K_BND then
    wait_special := true;
    special_tag := close_tag;
  endif;
  if read_wait & !vsb_hit(read_gran) then
    read_wait := false;
    undefine read_gran;
  endif;
  if rd != 0 then
    read_wait := true;
    read_gran := rd - 1;
  endif;

  -- rollback: halt, then discard back to the target
  if freeze & !halted then
    if halt_cnt = 0 then
      halted := true;
    else
      halt_cnt := halt_cnt - 1;
    endif;
  elsif halted then
    for i: 0..PENDING-1 do
      if pend[i].used & pend[i].has_ckpt then free_row(pend[i].ckpt); endif;
      undefine pend[i];
      pend[i].used := false;
    endfor;
    -- every store left must be newer than the target
    for i: 0..VSB-1 do
      if vsb[i].used then
        assert tag_dist(tgt_tag, vsb[i].tag) >= 1
               & tag_dist(tgt_tag, vsb[i].tag) <= tag_dist(tgt_tag, open_tag) "verified store discarded";
      endif;
    endfor;
    for i: 0..VSB-1 do
      undefine vsb[i];
      vsb[i].used := false;
    endfor;
    live := rows[tgt_ckpt].map;
    undefine sig1;
    sig1.valid := false;
    undefine sig2;
    sig2.valid := false;
    open_tag := (tgt_tag + 1) % TAGS;
    cnt := 0; st := 0; last_st := false; undefine last_gran;
    open_rec := false;
    merged_rec := false; merged_stores := false; merged_instr := false;
    freeze := false;
    halted := false;
    settle := SETTLE;
    mid_instr := false;
    mid_instr_q := false;
    read_wait := false;
    undefine read_gran;
    wait_special := false;
    undefine special_tag;
    special_ok := false;
  endif;

  -- keep the target tag fixed so states differing only by a tag rotation merge
  renorm(tag_dist(TAGS - 1, tgt_tag));
end;
endruleset;

rule "enter wfi"
  !wfi & !mid_instr & !read_wait & !wait_special & !halted
==>
begin
  wfi := true;
end;

startstate
begin
  cnt := 0; st := 0; last_st := false; undefine last_gran;
  open_rec := false; open_tag := 0; mid_instr_q := false;
  merged_rec := false; merged_stores := false; merged_instr := false;
  for i: 0..PENDING-1 do
    undefine pend[i];
    pend[i].used := false;
  endfor;
  tgt_valid := false; undefine tgt_ckpt; tgt_tag := TAGS - 1; tgt_bnd := false;
  freeze := false; settle := 0; idle := 0; special_ok := false;
  undefine sig1; sig1.valid := false;
  undefine sig2; sig2.valid := false;
  for k: ckpt_t do
    undefine rows[k];
    rows[k].valid := false;
  endfor;
  live[0] := 0;
  short2 := false;
  for i: 0..VSB-1 do
    undefine vsb[i];
    vsb[i].used := false;
  endfor;
  mid_instr := false; read_wait := false; undefine read_gran;
  wfi := false; wait_special := false; undefine special_tag;
  halt_cnt := 0; halted := false;
  split_close := false;
end;

-- checkpoint rows: each in use exactly once, free rows hold nothing
invariant "checkpoint index shared"
  forall i: 0..PENDING-1 do
    (pend[i].used & pend[i].has_ckpt) ->
      (!(tgt_valid & tgt_ckpt = pend[i].ckpt)
       & forall j: 0..PENDING-1 do
           (j != i & pend[j].used & pend[j].has_ckpt) -> pend[j].ckpt != pend[i].ckpt
         endforall)
  endforall;

invariant "row in use is valid"
  forall k: ckpt_t do ckpt_in_use(k) -> rows[k].valid endforall;

invariant "row valid but unused"
  forall k: ckpt_t do rows[k].valid -> ckpt_in_use(k) endforall;

invariant "dropped entry not alone"
  forall i: 0..PENDING-1 do
    (pend[i].used & !pend[i].has_ckpt) -> (i = 0 & !pend[1].used)
  endforall;

invariant "pending list has holes"
  !pend[0].used -> !pend[1].used;

invariant "tags wrapped onto the target"
  open_tag != tgt_tag;

invariant "open tag too far ahead of the target"
  tag_dist(tgt_tag, open_tag) <= LEAD_MAX;

invariant "close between the records of one instruction"
  !split_close;

invariant "special_ok with pending"
  special_ok -> pend_count() = 0;

-- every buffered store gets out or the core can still run
liveness "stores drain"
  forall i: 0..VSB-1 do !vsb[i].used endforall & !freeze & !halted & !wait_special;
