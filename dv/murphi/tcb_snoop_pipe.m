-- Snoop pipeline and write tracker chain, cycle model

const
  NWT: 3;
  SCRED: 2;
  DCRED: 2;
  RCRED: 2;

  -- Rules added after counterexamples, false gives the plan as first written
  FIX_LAND_HEAD: true;
  FIX_WB_COPY: true;
  FIX_FREE_READ: true;
  FIX_LINK_TAIL: true;

  -- Snoop credit returned only with a data-out and a response credit set aside
  -- for each snoop, false sets one pair aside for all of them
  RESERVE: true;

  E_DRET: 1;
  E_RRET: 2;
  E_OWB: 3;
  E_CPU: 4;
  E_OLD: 5;

type
  trk_t: 0..NWT-1;
  trk_opt_t: 0..NWT;
  count_t: 0..NWT;
  pend_t: 0..8;

  -- At most one of these per cycle (0 is none): credit returns, other-line
  -- WriteBack, CPU store, oldest flag of a tracker
  env_t: 0..E_OLD+NWT-1;
  stage_t: 1..7;

  tstate_t: enum { T_FREE, T_READY, T_ACQ, T_HELD, T_COMM, T_WBP, T_REL };

  -- Slot contents relative to the line's latest committed value
  data_t: enum { D_OWN, D_OWN_NEW, D_OWN_OLD, D_NEW, D_OLD };

  -- Snoop for the modelled line, or for another line with or without data
  skind_t: enum { K_X, K_YD, K_YI };
  rsp_t: enum { R_I, R_D };

  tracker_t: record
    st: tstate_t;
    slot: data_t;
    old: boolean;
    head: boolean;
    succ: trk_opt_t;
  end;

  snoop_t: record
    valid: boolean;
    kind: skind_t;
    match: array [trk_t] of boolean;
    rsp: rsp_t;
    src: trk_opt_t;
    data: data_t;
  end;

  copy_t: record
    stage: 0..2;
    src: trk_t;
    dst: trk_t;
    data: data_t;
    cancel: boolean;
  end;

var
  trk: array [trk_t] of tracker_t;
  pipe: array [stage_t] of snoop_t;
  cp: copy_t;

  -- Credits held by the bridge, and snoop credits held by the home
  dc: 0..DCRED;
  rc: 0..RCRED;
  hs: 0..SCRED;

  -- Home and ghost state
  dir_bridge: boolean;
  home_latest: boolean;
  wb_id: trk_opt_t;
  wb_data: data_t;
  wb_drop: boolean;

  -- WriteBack data handed over in this cycle
  wb_handover: boolean;

-- Helpers

function in_cam(i: trk_t): boolean;
begin
  return trk[i].st = T_READY | trk[i].st = T_ACQ | trk[i].st = T_HELD
       | trk[i].st = T_COMM | trk[i].st = T_WBP;
end;

function head_of(): trk_opt_t;
var h: trk_opt_t;
begin
  h := NWT;
  for i: trk_t do
    if trk[i].head then
      h := i;
    endif;
  endfor;
  return h;
end;

function x_out(): boolean;
begin
  for s: stage_t do
    if pipe[s].valid then
      if pipe[s].kind = K_X then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

function in_flight(): pend_t;
var n: pend_t;
begin
  n := 0;
  for s: stage_t do
    if pipe[s].valid then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

-- Data-out credits a WriteBack must leave alone
function reserved(): pend_t;
begin
  if RESERVE then
    return hs + in_flight();
  endif;
  if pipe[7].valid then
    if pipe[7].kind = K_YD then
      return 1;
    elsif pipe[7].kind = K_X then
      if pipe[7].rsp = R_D then
        return 1;
      endif;
    endif;
  endif;
  return 0;
end;

function stale(d: data_t): data_t;
begin
  if d = D_NEW then
    return D_OLD;
  elsif d = D_OWN_NEW then
    return D_OWN_OLD;
  endif;
  return d;
end;

function own_over(d: data_t): data_t;
begin
  if d = D_NEW then
    return D_OWN_NEW;
  endif;
  return D_OWN_OLD;
end;

function reads_at(s: stage_t): boolean;
begin
  if pipe[s].valid then
    if pipe[s].kind = K_YD then
      return true;
    elsif pipe[s].kind = K_X then
      return pipe[s].rsp = R_D;
    endif;
  endif;
  return false;
end;

function s4_reads(): boolean;
begin
  return reads_at(4);
end;

-- Copy start: successor of a committed head, oldest, data buffered, port free
function copy_go(): boolean;
var h: trk_opt_t;
var b: trk_opt_t;
begin
  if cp.stage != 0 | s4_reads() then
    return false;
  endif;
  h := head_of();
  if h = NWT then
    return false;
  endif;
  if trk[h].st != T_COMM then
    return false;
  endif;
  b := trk[h].succ;
  if b = NWT then
    return false;
  endif;
  return trk[b].st = T_READY & trk[b].old;
end;

-- WriteBack send: committed head, read port and a free data-out credit
function wb_ok(): boolean;
var h: trk_opt_t;
begin
  h := head_of();
  if h = NWT then
    return false;
  endif;
  if trk[h].st != T_COMM | s4_reads() | copy_go() then
    return false;
  endif;
  -- No WriteBack read in the cycle after a snoop read. WriteBack data is handed
  -- over one cycle after its read and snoop data two cycles after.
  if reads_at(5) then
    return false;
  endif;
  if FIX_WB_COPY & cp.stage != 0 then
    if cp.src = h then
      return false;
    endif;
  endif;
  return dc >= reserved() + 1;
end;

function grant_ok(): boolean;
var h: trk_opt_t;
begin
  h := head_of();
  if h = NWT | x_out() | cp.stage = 2 then
    return false;
  endif;
  return trk[h].st = T_ACQ;
end;

function old_ok(i: trk_t): boolean;
begin
  if trk[i].st = T_READY | trk[i].st = T_ACQ | trk[i].st = T_HELD then
    return !trk[i].old;
  endif;
  return false;
end;

-- Latest committed value in a holder, a WriteBack or snoop data in flight
function latest_held(): boolean;
begin
  if home_latest then
    return true;
  endif;
  for i: trk_t do
    if trk[i].st = T_COMM | trk[i].st = T_WBP | trk[i].st = T_REL then
      if trk[i].slot = D_NEW then
        return true;
      endif;
    endif;
  endfor;
  if wb_id != NWT then
    if wb_data = D_NEW then
      return true;
    endif;
  endif;
  for s := 5 to 7 do
    if pipe[s].valid then
      if pipe[s].kind = K_X then
        if pipe[s].rsp = R_D then
          if pipe[s].data = D_NEW then
            return true;
          endif;
        endif;
      endif;
    endif;
  endfor;
  return false;
end;

function free_of(): trk_opt_t;
begin
  for i: trk_t do
    if trk[i].st = T_FREE then
      return i;
    endif;
  endfor;
  return NWT;
end;

function chain_ok(): boolean;
var n: count_t;
var m: count_t;
var i: trk_opt_t;
begin
  n := 0;
  for j: trk_t do
    if in_cam(j) then
      n := n + 1;
    endif;
  endfor;
  i := head_of();
  m := 0;
  while i != NWT do
    if !in_cam(i) | m = n then
      return false;
    endif;
    m := m + 1;
    i := trk[i].succ;
  endwhile;
  return m = n;
end;

-- Ghost updates

-- A newer value becomes the latest, every other copy becomes stale
procedure bump(except: trk_opt_t);
begin
  for i: trk_t do
    if trk[i].st != T_FREE & i != except then
      trk[i].slot := stale(trk[i].slot);
    endif;
  endfor;
  if cp.stage != 0 then
    cp.data := stale(cp.data);
  endif;
  for s := 5 to 7 do
    if pipe[s].valid then
      if pipe[s].kind = K_X then
        if pipe[s].rsp = R_D then
          pipe[s].data := stale(pipe[s].data);
        endif;
      endif;
    endif;
  endfor;
  if wb_id != NWT then
    wb_data := stale(wb_data);
  endif;
end;

procedure commit(i: trk_t);
begin
  assert trk[i].st = T_READY | trk[i].st = T_HELD "write takes effect twice";
  assert trk[i].slot = D_OWN_NEW "write commits over a stale or incomplete line";
  trk[i].st := T_COMM;
  trk[i].slot := D_NEW;
  undefine trk[i].old;
  bump(i);
  home_latest := false;
end;

-- Leave the chain at the head and promote the successor
procedure release(i: trk_t);
var s: trk_opt_t;
begin
  assert trk[i].head "release of a tracker that is not the head";
  s := trk[i].succ;
  trk[i].head := false;
  if s != NWT then
    trk[s].head := true;
  endif;
  trk[i].st := T_REL;
  undefine trk[i].succ;
  undefine trk[i].old;
  if cp.stage != 0 then
    if cp.src = i then
      cp.cancel := true;
    endif;
  endif;
end;

procedure clear_stage(s: stage_t);
begin
  undefine pipe[s];
  pipe[s].valid := false;
end;

-- Reset

startstate "reset"
begin
  for i: trk_t do
    undefine trk[i];
    trk[i].st := T_FREE;
    trk[i].head := false;
  endfor;
  for s: stage_t do
    clear_stage(s);
  endfor;
  undefine cp;
  cp.stage := 0;
  dc := 0;
  rc := 0;
  hs := 0;
  dir_bridge := false;
  home_latest := true;
  wb_id := NWT;
  undefine wb_data;
  undefine wb_drop;
  wb_handover := false;
end;

-- One clock edge

ruleset snp: 0..3; grt: boolean; wbgo: boolean; wbk: boolean; alc: boolean; env: env_t do
alias
  dret: env = E_DRET;
  rret: env = E_RRET;
  owb: env = E_OWB;
  cst: env = E_CPU
do
rule "clock"
  (snp = 0 | hs >= 1)
  & (snp != 1 | (dir_bridge & !x_out()))
  & (!grt | grant_ok())
  & (env < E_OLD | old_ok(env - E_OLD))
  & (!wbgo | wb_ok())
  & (!wbk | wb_id != NWT)
  & (!dret | dc < DCRED)
  & (!rret | rc < RCRED)
  & (!owb | (!wbgo & dc >= reserved() + 1))
  & (!alc | (free_of() != NWT & cp.stage != 2 & !grt))
  & (!cst | (!dir_bridge & !x_out() & !grt))
==>
var
  h: trk_opt_t;
  h_st: tstate_t;
  tgt: trk_opt_t;
  go_copy: boolean;
  wb_src: data_t;
  m0: array [trk_t] of boolean;
  nf: trk_opt_t;
  t: trk_opt_t;
  ns: snoop_t;
  landed: boolean;
  landed_src: trk_opt_t;
  tail0: trk_opt_t;
begin
  -- Sample the registers
  h := head_of();
  if h != NWT then
    h_st := trk[h].st;
  endif;
  go_copy := copy_go();
  if wbgo then
    wb_src := trk[h].slot;
  endif;
  for i: trk_t do
    m0[i] := in_cam(i);
  endfor;
  nf := free_of();
  tail0 := NWT;
  for i: trk_t do
    if in_cam(i) then
      if trk[i].succ = NWT then
        tail0 := i;
      endif;
    endif;
  endfor;
  tgt := NWT;
  if pipe[3].valid then
    if pipe[3].kind = K_X then
      for i: trk_t do
        if pipe[3].match[i] & trk[i].head then
          tgt := i;
        endif;
      endfor;
    endif;
  endif;

  -- Hand over S6 snoop data and WriteBack data
  assert !(wb_handover & reads_at(6)) "snoop data and WriteBack data meet at the handover";
  wb_handover := wbgo;

  -- Send the S7 response
  if pipe[7].valid then
    assert rc >= 1 "snoop response waits for a response credit";
    rc := rc - 1;
    if pipe[7].kind = K_X then
      if pipe[7].rsp = R_D then
        assert dc >= 1 "snoop data waits for a data-out credit";
        assert pipe[7].data = D_NEW "SnpRespData does not carry the latest committed value";
        dc := dc - 1;
        home_latest := true;
        if wb_id != NWT then
          wb_drop := true;
        endif;
      endif;
      dir_bridge := false;
    elsif pipe[7].kind = K_YD then
      assert dc >= 1 "snoop data waits for a data-out credit";
      dc := dc - 1;
    endif;
  endif;

  -- Advance S4 to S7, S4 reads the slot and S6 hands the data over
  pipe[7] := pipe[6];
  pipe[6] := pipe[5];
  pipe[5] := pipe[4];
  if pipe[5].valid then
    if pipe[5].kind = K_X then
      if pipe[5].rsp = R_D then
        assert trk[pipe[5].src].st != T_FREE "snoop reads a freed slot";
        pipe[5].data := trk[pipe[5].src].slot;
      endif;
    endif;
  endif;
  clear_stage(4);

  -- Commit of the oldest holder
  if h != NWT then
    if h_st = T_HELD & trk[h].old then
      commit(h);
    endif;
  endif;

  -- Copy landing, promotion at the end of the landing cycle
  landed := false;
  landed_src := NWT;
  if cp.stage = 2 then
    assert trk[cp.dst].st != T_FREE "copy lands in a freed slot";
    trk[cp.dst].slot := own_over(cp.data);
    if !cp.cancel then
      landed := true;
      landed_src := cp.src;
      release(cp.src);
      commit(cp.dst);
    endif;
    undefine cp;
    cp.stage := 0;
  elsif cp.stage = 1 then
    cp.stage := 2;
  endif;

  -- Copy read from the head's slot
  if go_copy then
    cp.stage := 1;
    cp.src := h;
    cp.dst := trk[h].succ;
    cp.data := trk[h].slot;
    cp.cancel := false;
  endif;

  -- S3 decide on match and head
  if FIX_LAND_HEAD & landed & tgt = landed_src then
    tgt := head_of();
  endif;
  if pipe[3].valid then
    ns := pipe[3];
    undefine ns.match;
    if ns.kind = K_X then
      ns.rsp := R_I;
      if tgt != NWT then
        switch trk[tgt].st
        case T_HELD:
          assert !trk[tgt].old "oldest write gives up ownership";
          trk[tgt].st := T_READY;
        case T_COMM:
          ns.rsp := R_D;
          ns.src := tgt;
          if !(wbgo & tgt = h) then
            release(tgt);
          endif;
        case T_WBP, T_REL:
          ns.rsp := R_D;
          ns.src := tgt;
        endswitch;
      endif;
    endif;
    pipe[4] := ns;
  endif;

  -- Grant or fill, then WbAck
  if grt then
    trk[h].st := T_HELD;
    if home_latest then
      trk[h].slot := own_over(D_NEW);
    else
      trk[h].slot := own_over(D_OLD);
    endif;
    dir_bridge := true;
  endif;
  if wbk then
    if !wb_drop then
      assert wb_data = D_NEW | wb_data = D_OLD "WriteBack carries uncommitted data";
      home_latest := wb_data = D_NEW;
      dir_bridge := false;
    endif;
    t := wb_id;
    wb_id := NWT;
    undefine wb_data;
    undefine wb_drop;
    assert trk[t].st = T_WBP "WbAck for a tracker that is not write-back pending";
    release(t);
  endif;

  -- WriteBack send
  if wbgo then
    assert wb_src = D_NEW "WriteBack does not carry the latest committed value";
    assert wb_id = NWT "two WriteBacks for one line";
    dc := dc - 1;
    wb_id := h;
    wb_data := wb_src;
    wb_drop := false;
    if trk[h].st = T_COMM then
      trk[h].st := T_WBP;
    endif;
  endif;

  -- Acquire from the head
  if h != NWT then
    if h_st = T_READY & trk[h].st = T_READY then
      trk[h].st := T_ACQ;
    endif;
  endif;

  -- S2 compare, S1 capture
  pipe[3] := pipe[2];
  if pipe[3].valid then
    if pipe[3].kind = K_X then
      for i: trk_t do
        pipe[3].match[i] := m0[i];
      endfor;
    endif;
  endif;
  pipe[2] := pipe[1];
  clear_stage(1);
  if snp != 0 then
    hs := hs - 1;
    pipe[1].valid := true;
    if snp = 1 then
      pipe[1].kind := K_X;
    elsif snp = 2 then
      pipe[1].kind := K_YD;
    else
      pipe[1].kind := K_YI;
    endif;
  endif;

  -- Other lines and credit returns
  if owb then
    dc := dc - 1;
  endif;
  if dret then
    dc := dc + 1;
  endif;
  if rret then
    rc := rc + 1;
  endif;

  -- Allocation links behind the tail left after this edge
  if alc then
    t := tail0;
    if FIX_LINK_TAIL then
      t := NWT;
      for i: trk_t do
        if in_cam(i) then
          if trk[i].succ = NWT then
            t := i;
          endif;
        endif;
      endfor;
    endif;
    trk[nf].st := T_READY;
    trk[nf].slot := D_OWN;
    trk[nf].old := false;
    trk[nf].succ := NWT;
    if t = NWT then
      trk[nf].head := true;
    else
      trk[t].succ := nf;
    endif;
  endif;

  -- Free released trackers
  for i: trk_t do
    if trk[i].st = T_REL then
      t := NWT;
      if pipe[4].valid then
        if pipe[4].kind = K_X then
          if pipe[4].rsp = R_D then
            t := pipe[4].src;
          endif;
        endif;
      endif;
      if !(FIX_FREE_READ & t = i) then
        assert t != i "tracker freed while a snoop still has to read its slot";
        if cp.stage != 0 then
          assert cp.dst != i "tracker freed while a copy writes its slot";
        endif;
        undefine trk[i];
        trk[i].st := T_FREE;
        trk[i].head := false;
      endif;
    endif;
  endfor;

  -- Return a snoop credit
  if hs + in_flight() < SCRED then
    if dc >= reserved() + 1 & rc >= reserved() + 1 then
      hs := hs + 1;
    endif;
  endif;

  -- CPU store on a line it owns
  if cst then
    assert home_latest "CPU line misses a committed write";
    bump(NWT);
    home_latest := true;
  endif;

  -- Stream oldest flag
  if env >= E_OLD then
    t := env - E_OLD;
    if trk[t].st = T_READY | trk[t].st = T_ACQ | trk[t].st = T_HELD then
      trk[t].old := true;
    endif;
  endif;
end;
endalias;
endruleset;

-- Properties

invariant "never two heads for a line"
  forall i: trk_t do forall j: trk_t do
    (i != j & trk[i].head) -> !trk[j].head
  endforall endforall;

invariant "chain reaches every tracker of the line from its head"
  chain_ok();

invariant "home and bridge never both own the line"
  !dir_bridge -> forall i: trk_t do trk[i].st != T_HELD & trk[i].st != T_COMM endforall;

invariant "every snoop in flight has its credits set aside"
  RESERVE -> (rc >= hs + in_flight() & dc >= hs + in_flight());

invariant "latest committed value is held somewhere"
  latest_held();

liveness "line can drain"
  forall i: trk_t do trk[i].st = T_FREE endforall & wb_id = NWT & !x_out();

-- Cases the run must reach

cover "snoop decides while a copy is in flight"
  cp.stage != 0 & pipe[3].valid & pipe[3].kind = K_X;

cover "snoop decides in the landing cycle"
  cp.stage = 2 & pipe[3].valid & pipe[3].kind = K_X;

cover "copy cancelled in its read cycle"
  cp.stage = 1 & cp.cancel;

cover "copy cancelled in flight"
  cp.stage = 2 & cp.cancel;

cover "three writes chained on the line"
  forall i: trk_t do in_cam(i) endforall;

cover "snoop reads a write-back pending line"
  pipe[4].valid & pipe[4].kind = K_X & pipe[4].rsp = R_D & wb_id != NWT;

cover "released tracker waits for a snoop read"
  exists i: trk_t do trk[i].st = T_REL endexists;

cover "WriteBack data handed over in the cycle after snoop data"
  wb_handover & reads_at(7);

cover "WriteBack dropped after SnpRespData"
  wb_id != NWT & wb_drop;

cover "every free data-out credit used while a snoop is in flight"
  dc = hs + in_flight() & in_flight() >= 1 & dc < DCRED;
