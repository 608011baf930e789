-- Bridge fabric protocol

const
  -- run 1 order, 2 streams, 3 chain, 4 liveness
  CONFIG: 1;

  LINES: (CONFIG = 3 | CONFIG = 4) ? 1 : 2;
  STREAMS: (CONFIG = 2 | CONFIG = 3) ? 2 : 1;
  WRITERS: CONFIG = 3 ? 3 : 2;
  READERS: 1;
  WRITES: CONFIG = 3 ? 3 : 2;
  READS: 1;
  STORES: 1;
  MISSES: CONFIG = 2 ? 1 : 2;
  RETRIES: (CONFIG = 1 | CONFIG = 4) ? 1 : 0;
  ERRORS: (CONFIG = 1 | CONFIG = 4) ? 1 : 0;
  TIMEOUTS: 1;
  RELAXED: CONFIG = 2 | CONFIG = 3;
  CHECK_LIVENESS: CONFIG = 4;
  REQ_DEPTH: 3;

  -- true restores the quarantine answer that model_wb_timeout_snoop disproves
  QUARANTINED_WBP_ANSWERS_I: false;

type
  Line: scalarset(LINES);
  Stream: scalarset(STREAMS);
  WriteId: 0..WRITERS-1;
  ReadId: 0..READERS-1;
  TrackerId: 0..WRITERS+READERS-1;
  ChainPos: 0..WRITERS+READERS;
  Seq: 1..WRITES;
  Value: 0..WRITES+STORES;
  Byte: 0..1;
  Data: array [Byte] of Value;
  Mask: enum { MASK_FULL, MASK_LOW, MASK_HIGH };

  WriteState: enum { W_IDLE, W_WAIT, W_READY, W_ACQ, W_HELD, W_COPY, W_COMMIT, W_WBP, W_DONE };
  Writer: record
    state: WriteState;
    line: Line;
    stream: Stream;
    mask: Mask;
    relaxed: boolean;
    seq: Seq;
    data: Data;
    committed: boolean;
    failed: boolean;
    quarantined: boolean;
    in_ring: boolean;
    snooped: boolean;
  end;

  ReadState: enum { R_IDLE, R_WAIT, R_ISSUE, R_ACQ, R_HAVE, R_LIN };
  Reader: record
    state: ReadState;
    line: Line;
    stream: Stream;
    fence_valid: boolean;
    fence: WriteId;
    older: 0..WRITES;
    data: Data;
    failed: boolean;
    quarantined: boolean;
  end;

  Chain: record
    count: ChainPos;
    id: array [0..WRITERS+READERS-1] of TrackerId;
  end;
  Ring: record
    count: 0..WRITERS;
    id: array [0..WRITERS-1] of WriteId;
  end;

  ReqOp: enum { REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_CLAIM_UNIQUE, REQ_WRITE_BACK, REQ_CLEAN_EVICT };
  Request: record
    op: ReqOp;
    tid: TrackerId;
  end;
  RequestQueue: record
    count: 0..REQ_DEPTH;
    entry: array [0..REQ_DEPTH-1] of Request;
  end;
  SnoopResp: enum { SNP_RESP_I, SNP_RESP_DATA };
  ResponseOut: record
    ack_valid: boolean;
    ack_tid: TrackerId;
    snp_valid: boolean;
    snp_op: SnoopResp;
  end;
  DataFlit: record
    valid: boolean;
    data: Data;
  end;
  RspOp: enum { RSP_NONE, RSP_GRANT, RSP_WB_ACK, RSP_RETRY, RSP_ERROR };

  HomeState: enum { H_IDLE, H_WAIT_ACK, H_SNOOP };
  Home: record
    state: HomeState;
    ack_tid: TrackerId;
    bridge_unique: boolean;
    bridge_shared: boolean;
    drop_wb: boolean;
    mem: Data;
  end;
  CpuState: enum { C_I, C_S, C_E, C_M };
  Cpu: record
    state: CpuState;
    data: Data;
  end;

  GhostStatus: enum { G_PENDING, G_VISIBLE, G_FAILED };
  GhostWrite: record
    status: GhostStatus;
    stream: Stream;
    relaxed: boolean;
  end;

var
  -- bridge
  wt: array [WriteId] of Writer;
  rt: array [ReadId] of Reader;
  chain: array [Line] of Chain;
  ring: array [Stream] of Ring;
  stream_error: array [Stream] of boolean;

  -- channels
  req: array [Line] of RequestQueue;
  rsp_out: array [Line] of ResponseOut;
  wb_data: array [WriteId] of DataFlit;
  snp_data: array [Line] of DataFlit;
  snp: array [Line] of boolean;
  rsp_in: array [TrackerId] of RspOp;
  data_in: array [TrackerId] of DataFlit;

  -- home and CPU
  home: array [Line] of Home;
  cpu: array [Line] of Cpu;

  -- ghost state and bounds
  ghost_line: array [Line] of Data;
  ghost_write: array [Seq] of GhostWrite;
  writes_issued: 0..WRITES;
  reads_issued: 0..READS;
  stores_done: 0..STORES;
  misses_done: 0..MISSES;
  retries_used: 0..RETRIES;
  errors_used: 0..ERRORS;
  timeouts_used: 0..TIMEOUTS;

-- Small helpers

function InMask(m: Mask; b: Byte): boolean;
begin
  return m = MASK_FULL | (m = MASK_LOW & b = 0) | (m = MASK_HIGH & b = 1);
end;

function IsWriter(t: TrackerId): boolean;
begin
  return t < WRITERS;
end;

function ReaderOf(t: TrackerId): ReadId;
begin
  return t - WRITERS;
end;

function HeadOf(l: Line): TrackerId;
begin
  assert chain[l].count > 0 "head of an empty chain";
  return chain[l].id[0];
end;

function HeadQuarantined(l: Line): boolean;
var h: TrackerId;
begin
  if chain[l].count = 0 then
    return false;
  endif;
  h := chain[l].id[0];
  if IsWriter(h) then
    return wt[h].quarantined;
  else
    return rt[ReaderOf(h)].quarantined;
  endif;
end;

function IsOldest(t: WriteId): boolean;
var s: Stream;
begin
  s := wt[t].stream;
  return ring[s].count > 0 & ring[s].id[0] = t;
end;

function CanPush(l: Line): boolean;
begin
  return req[l].count < REQ_DEPTH;
end;

-- Request channel

procedure Push(l: Line; op: ReqOp; t: TrackerId);
begin
  assert req[l].count < REQ_DEPTH "request queue overflow";
  req[l].entry[req[l].count].op := op;
  req[l].entry[req[l].count].tid := t;
  req[l].count := req[l].count + 1;
end;

procedure PopRequest(l: Line);
begin
  for i: 0..REQ_DEPTH-2 do
    if i + 1 < req[l].count then
      req[l].entry[i] := req[l].entry[i + 1];
    endif;
  endfor;
  req[l].count := req[l].count - 1;
  undefine req[l].entry[req[l].count];
end;

procedure SendCompAck(l: Line; t: TrackerId);
begin
  assert !rsp_out[l].ack_valid "two CompAcks in flight for one line";
  rsp_out[l].ack_valid := true;
  rsp_out[l].ack_tid := t;
end;

-- Tracker release

procedure FreeWriter(t: WriteId);
begin
  assert rsp_in[t] = RSP_NONE & !data_in[t].valid & !wb_data[t].valid
    "write tracker freed with a message in flight";
  undefine wt[t];
  wt[t].state := W_IDLE;
end;

procedure FreeReader(r: ReadId);
begin
  assert rsp_in[r + WRITERS] = RSP_NONE & !data_in[r + WRITERS].valid
    "read tracker freed with a message in flight";
  undefine rt[r];
  rt[r].state := R_IDLE;
end;

-- Remove the head and promote the next live op
procedure PopChain(l: Line);
var h: TrackerId;
    done: boolean;
begin
  for i: 0..WRITERS+READERS-2 do
    if i + 1 < chain[l].count then
      chain[l].id[i] := chain[l].id[i + 1];
    endif;
  endfor;
  chain[l].count := chain[l].count - 1;
  undefine chain[l].id[chain[l].count];

  done := false;
  while !done & chain[l].count > 0 do
    h := chain[l].id[0];
    done := true;
    if IsWriter(h) then
      if wt[h].state = W_WAIT then
        if wt[h].failed then
          -- failed ops leave with no fabric message
          wt[h].state := W_DONE;
          if !wt[h].in_ring then
            FreeWriter(h);
          endif;
          for i: 0..WRITERS+READERS-2 do
            if i + 1 < chain[l].count then
              chain[l].id[i] := chain[l].id[i + 1];
            endif;
          endfor;
          chain[l].count := chain[l].count - 1;
          undefine chain[l].id[chain[l].count];
          done := false;
        else
          wt[h].state := W_READY;
        endif;
      endif;
    else
      if rt[ReaderOf(h)].state = R_WAIT then
        if rt[ReaderOf(h)].failed then
          FreeReader(ReaderOf(h));
          for i: 0..WRITERS+READERS-2 do
            if i + 1 < chain[l].count then
              chain[l].id[i] := chain[l].id[i + 1];
            endif;
          endfor;
          chain[l].count := chain[l].count - 1;
          undefine chain[l].id[chain[l].count];
          done := false;
        else
          rt[ReaderOf(h)].state := R_ISSUE;
        endif;
      endif;
    endif;
  endwhile;
end;

procedure WriterLeave(t: WriteId);
var l: Line;
begin
  l := wt[t].line;
  assert chain[l].count > 0 & chain[l].id[0] = t "write leaves from behind the head";
  wt[t].state := W_DONE;
  undefine wt[t].snooped;
  if !wt[t].in_ring then
    FreeWriter(t);
  endif;
  PopChain(l);
end;

procedure ReaderLeave(r: ReadId);
var l: Line;
begin
  l := rt[r].line;
  assert chain[l].count > 0 & chain[l].id[0] = r + WRITERS "read leaves from behind the head";
  FreeReader(r);
  PopChain(l);
end;

-- Failure of one uncommitted write
procedure MarkFailed(t: WriteId);
var l: Line;
begin
  if !wt[t].committed & !wt[t].failed then
    l := wt[t].line;
    wt[t].failed := true;
    assert ghost_write[wt[t].seq].status = G_PENDING "write fails after it took effect";
    ghost_write[wt[t].seq].status := G_FAILED;
    switch wt[t].state
    case W_WAIT, W_ACQ:
      -- waits for its turn or for the response
    case W_READY:
      WriterLeave(t);
    case W_HELD:
      Push(l, REQ_CLEAN_EVICT, t);
      WriterLeave(t);
    case W_COPY:
      wt[t].state := W_WAIT;
    else
      error "write fails in an unexpected state";
    endswitch;
  endif;
end;

-- Stream error: the write and every younger uncommitted write of its stream fail
procedure FailWriter(t: WriteId);
var s: Stream;
    younger: boolean;
    u: WriteId;
begin
  s := wt[t].stream;
  stream_error[s] := true;
  younger := false;
  for i: 0..WRITERS-1 do
    if i < ring[s].count then
      u := ring[s].id[i];
      if u = t then
        younger := true;
      elsif younger & wt[u].state != W_IDLE then
        MarkFailed(u);
      endif;
    endif;
  endfor;
  if wt[t].state != W_IDLE & wt[t].state != W_DONE then
    MarkFailed(t);
  endif;
end;

-- Every op behind a quarantined head fails at once
procedure FailFollowers(l: Line);
var f: TrackerId;
begin
  for i: 1..WRITERS+READERS-1 do
    if i < chain[l].count then
      f := chain[l].id[i];
      cover true "op behind a quarantined head fails at once";
      if IsWriter(f) then
        if !wt[f].committed then
          FailWriter(f);
        endif;
      else
        rt[ReaderOf(f)].failed := true;
      endif;
    endif;
  endfor;
end;

-- Commit and inheritance

procedure TakeEffect(t: WriteId);
var l: Line;
begin
  l := wt[t].line;
  assert ghost_write[wt[t].seq].status = G_PENDING "write takes effect twice";
  for b: Byte do
    if InMask(wt[t].mask, b) then
      ghost_line[l][b] := wt[t].seq;
    else
      assert !isundefined(wt[t].data[b]) "commit with an unfilled byte";
      assert wt[t].data[b] = ghost_line[l][b] "commit merges stale data";
    endif;
  endfor;
  ghost_write[wt[t].seq].status := G_VISIBLE;
  wt[t].committed := true;
  wt[t].state := W_COMMIT;
end;

function CopySource(t: WriteId): boolean;
var l: Line;
    h: TrackerId;
begin
  l := wt[t].line;
  if chain[l].count < 2 then
    return false;
  endif;
  if chain[l].id[1] != t then
    return false;
  endif;
  h := chain[l].id[0];
  return IsWriter(h) & wt[h].state = W_COMMIT;
end;

function RingCanPop(s: Stream): boolean;
var t: WriteId;
begin
  if ring[s].count = 0 then
    return false;
  endif;
  t := ring[s].id[0];
  return wt[t].committed | wt[t].failed;
end;

procedure Linearize(r: ReadId);
var l: Line;
    s: Stream;
begin
  l := rt[r].line;
  s := rt[r].stream;
  for b: Byte do
    assert rt[r].data[b] = ghost_line[l][b] "read returns data other than the latest visible write";
  endfor;
  for q: Seq do
    if q <= rt[r].older then
      if ghost_write[q].stream = s then
        assert ghost_write[q].status != G_PENDING "read passes an older write of its stream";
      endif;
    endif;
  endfor;
  rt[r].state := R_LIN;
end;

procedure PopRing(s: Stream);
var t: WriteId;
begin
  t := ring[s].id[0];
  for i: 0..WRITERS-2 do
    if i + 1 < ring[s].count then
      ring[s].id[i] := ring[s].id[i + 1];
    endif;
  endfor;
  ring[s].count := ring[s].count - 1;
  undefine ring[s].id[ring[s].count];
  wt[t].in_ring := false;

  -- fence event
  for r: ReadId do
    if rt[r].state != R_IDLE then
      if rt[r].fence_valid then
        if rt[r].fence = t then
          rt[r].fence_valid := false;
          undefine rt[r].fence;
          if rt[r].state = R_HAVE then
            Linearize(r);
          endif;
        endif;
      endif;
    endif;
  endfor;

  if wt[t].state = W_DONE then
    FreeWriter(t);
  endif;
end;

-- Apply every commit, copy start and pointer step that holds now
-- This runs at the end of every step because a commit due in a cycle goes ahead of
-- the snoop decided in that cycle, so a stream's oldest write never gives its line up.
procedure Settle();
var progress: boolean;
begin
  progress := true;
  while progress do
    progress := false;
    for t: WriteId do
      if wt[t].state = W_HELD then
        if !wt[t].failed & (wt[t].relaxed | IsOldest(t)) then
          TakeEffect(t);
          progress := true;
        endif;
      elsif wt[t].state = W_WAIT then
        if !wt[t].failed & (wt[t].relaxed | IsOldest(t)) then
          if CopySource(t) then
            wt[t].state := W_COPY;
            progress := true;
          endif;
        endif;
      endif;
    endfor;
    for s: Stream do
      if RingCanPop(s) then
        PopRing(s);
        progress := true;
      endif;
    endfor;
  endwhile;
end;

-- Drained bridge, home and channels
function Quiet(): boolean;
begin
  for t: WriteId do
    if wt[t].state != W_IDLE then
      return false;
    endif;
  endfor;
  for r: ReadId do
    if rt[r].state != R_IDLE then
      return false;
    endif;
  endfor;
  for l: Line do
    if req[l].count > 0 | home[l].state != H_IDLE | snp[l] | rsp_out[l].ack_valid
       | rsp_out[l].snp_valid | snp_data[l].valid then
      return false;
    endif;
  endfor;
  for t: TrackerId do
    if rsp_in[t] != RSP_NONE | data_in[t].valid then
      return false;
    endif;
  endfor;
  for t: WriteId do
    if wb_data[t].valid then
      return false;
    endif;
  endfor;
  return true;
end;

-- Ownership travels with a WriteBack until the home takes it
function WriteBackQueued(t: WriteId): boolean;
var l: Line;
begin
  l := wt[t].line;
  return exists i: 0..REQ_DEPTH-1 do
    i < req[l].count & req[l].entry[i].op = REQ_WRITE_BACK & req[l].entry[i].tid = t
  endexists;
end;

-- Owners in M or E, across the CPU cache and the bridge
function Owners(l: Line): 0..WRITERS+1;
var n: 0..WRITERS+1;
begin
  n := 0;
  if cpu[l].state = C_E | cpu[l].state = C_M then
    n := n + 1;
  endif;
  for t: WriteId do
    if wt[t].state != W_IDLE then
      if wt[t].line = l then
        if wt[t].state = W_HELD | wt[t].state = W_COMMIT
           | (wt[t].state = W_WBP & !wt[t].snooped & WriteBackQueued(t)) then
          n := n + 1;
        endif;
      endif;
    endif;
  endfor;
  return n;
end;

function SharedCopy(l: Line): boolean;
begin
  return exists r: ReadId do
    rt[r].state != R_IDLE & rt[r].line = l & (rt[r].state = R_HAVE | rt[r].state = R_LIN)
  endexists;
end;

-- Older writes of a non-relaxed write's stream are visible
function OrderHolds(v: Value): boolean;
begin
  if v = 0 | v > WRITES then
    return true;
  endif;
  if ghost_write[v].relaxed then
    return true;
  endif;
  for q: Seq do
    if q < v then
      if ghost_write[q].stream = ghost_write[v].stream & ghost_write[q].status != G_VISIBLE then
        return false;
      endif;
    endif;
  endfor;
  return true;
end;

-- Dirty data that the home has not received yet
function DirtyElsewhere(l: Line): boolean;
begin
  if cpu[l].state = C_M then
    return true;
  endif;
  if rsp_out[l].snp_valid & rsp_out[l].snp_op = SNP_RESP_DATA then
    return true;
  endif;
  return exists t: WriteId do
    wt[t].state != W_IDLE & wt[t].line = l & (wt[t].state = W_COMMIT | wt[t].state = W_WBP)
  endexists;
end;

startstate "reset"
begin
  for t: WriteId do
    undefine wt[t];
    wt[t].state := W_IDLE;
    undefine wb_data[t].data;
    wb_data[t].valid := false;
  endfor;
  for r: ReadId do
    undefine rt[r];
    rt[r].state := R_IDLE;
  endfor;
  for l: Line do
    undefine chain[l];
    chain[l].count := 0;
    undefine req[l];
    req[l].count := 0;
    undefine rsp_out[l];
    rsp_out[l].ack_valid := false;
    rsp_out[l].snp_valid := false;
    undefine snp_data[l].data;
    snp_data[l].valid := false;
    snp[l] := false;
    undefine home[l].ack_tid;
    home[l].state := H_IDLE;
    home[l].bridge_unique := false;
    home[l].bridge_shared := false;
    home[l].drop_wb := false;
    for b: Byte do
      home[l].mem[b] := 0;
      ghost_line[l][b] := 0;
    endfor;
    cpu[l].state := C_I;
    undefine cpu[l].data;
  endfor;
  for s: Stream do
    undefine ring[s];
    ring[s].count := 0;
    stream_error[s] := false;
  endfor;
  for t: TrackerId do
    rsp_in[t] := RSP_NONE;
    undefine data_in[t].data;
    data_in[t].valid := false;
  endfor;
  undefine ghost_write;
  writes_issued := 0;
  reads_issued := 0;
  stores_done := 0;
  misses_done := 0;
  retries_used := 0;
  errors_used := 0;
  timeouts_used := 0;
end;

-- AXI master

ruleset l: Line; s: Stream; m: Mask; rx: boolean do
  rule "AXI write line op"
    writes_issued < WRITES & (RELAXED | !rx)
    & exists t: WriteId do wt[t].state = W_IDLE endexists
  ==>
  var t: WriteId;
      q: Seq;
  begin
    t := 0;
    while wt[t].state != W_IDLE do
      t := t + 1;
    endwhile;
    writes_issued := writes_issued + 1;
    q := writes_issued;
    ghost_write[q].status := G_PENDING;
    ghost_write[q].stream := s;
    ghost_write[q].relaxed := rx;

    wt[t].line := l;
    wt[t].stream := s;
    wt[t].mask := m;
    wt[t].relaxed := rx;
    wt[t].seq := q;
    for b: Byte do
      if InMask(m, b) then
        wt[t].data[b] := q;
      endif;
    endfor;
    wt[t].committed := false;
    wt[t].failed := false;
    wt[t].quarantined := false;
    wt[t].in_ring := true;
    ring[s].id[ring[s].count] := t;
    ring[s].count := ring[s].count + 1;

    -- link behind the tail
    if chain[l].count = 0 then
      wt[t].state := W_READY;
    else
      wt[t].state := W_WAIT;
    endif;
    chain[l].id[chain[l].count] := t;
    chain[l].count := chain[l].count + 1;

    if stream_error[s] | HeadQuarantined(l) then
      FailWriter(t);
    endif;
    Settle();
  end;
endruleset;

ruleset l: Line; s: Stream do
  rule "AXI read line op"
    reads_issued < READS
    & exists r: ReadId do rt[r].state = R_IDLE endexists
  ==>
  var r: ReadId;
  begin
    r := 0;
    while rt[r].state != R_IDLE do
      r := r + 1;
    endwhile;
    reads_issued := reads_issued + 1;
    rt[r].line := l;
    rt[r].stream := s;
    rt[r].older := writes_issued;
    rt[r].failed := false;
    rt[r].quarantined := false;

    -- fence on the youngest older write of the stream
    if ring[s].count > 0 then
      rt[r].fence_valid := true;
      rt[r].fence := ring[s].id[ring[s].count - 1];
    else
      rt[r].fence_valid := false;
    endif;

    if chain[l].count = 0 then
      rt[r].state := R_ISSUE;
    else
      rt[r].state := R_WAIT;
      if HeadQuarantined(l) then
        rt[r].failed := true;
      endif;
    endif;
    chain[l].id[chain[l].count] := r + WRITERS;
    chain[l].count := chain[l].count + 1;
  end;
endruleset;

-- Write tracker

ruleset t: WriteId do
  rule "write acquires"
    wt[t].state = W_READY & CanPush(wt[t].line)
  ==>
  begin
    assert !wt[t].failed "failed write acquires";
    if wt[t].mask = MASK_FULL then
      Push(wt[t].line, REQ_CLAIM_UNIQUE, t);
    else
      Push(wt[t].line, REQ_READ_UNIQUE, t);
    endif;
    wt[t].state := W_ACQ;
  end;

  rule "write window ends"
    wt[t].state = W_COMMIT & CanPush(wt[t].line)
    & !(exists u: WriteId do wt[u].state = W_COPY & wt[u].line = wt[t].line endexists)
  ==>
  begin
    Push(wt[t].line, REQ_WRITE_BACK, t);
    wb_data[t].valid := true;
    wb_data[t].data := wt[t].data;
    wt[t].state := W_WBP;
    wt[t].snooped := false;
  end;

  rule "inheritance copy lands"
    wt[t].state = W_COPY
  ==>
  var l: Line;
      a: TrackerId;
  begin
    l := wt[t].line;
    a := HeadOf(l);
    assert IsWriter(a) & wt[a].state = W_COMMIT & chain[l].id[1] = t "copy without its source";
    for b: Byte do
      if !InMask(wt[t].mask, b) then
        wt[t].data[b] := wt[a].data[b];
      endif;
    endfor;
    TakeEffect(t);
    cover true "inheritance copy lands";
    WriterLeave(a);
    Settle();
  end;

  rule "write times out"
    timeouts_used < TIMEOUTS & (wt[t].state = W_ACQ | wt[t].state = W_WBP)
    & !wt[t].quarantined
  ==>
  begin
    timeouts_used := timeouts_used + 1;
    wt[t].quarantined := true;
    FailWriter(t);
    FailFollowers(wt[t].line);
    Settle();
  end;

  rule "write takes response"
    rsp_in[t] != RSP_NONE
  ==>
  var l: Line;
      op: RspOp;
  begin
    l := wt[t].line;
    op := rsp_in[t];
    rsp_in[t] := RSP_NONE;
    switch op
    case RSP_GRANT:
      if wt[t].state = W_ACQ & wt[t].mask = MASK_FULL then
        SendCompAck(l, t);
        if wt[t].failed then
          if wt[t].quarantined then
            cover true "late Grant ends a quarantine";
          endif;
          Push(l, REQ_CLEAN_EVICT, t);
          WriterLeave(t);
        else
          wt[t].state := W_HELD;
        endif;
      else
        error "unexpected Grant";
      endif;
    case RSP_WB_ACK:
      if wt[t].state = W_WBP then
        if wt[t].quarantined then
          cover true "late WbAck ends a quarantine";
        endif;
        WriterLeave(t);
      else
        error "unexpected WbAck";
      endif;
    case RSP_RETRY:
      if wt[t].state = W_ACQ then
        if wt[t].failed then
          WriterLeave(t);
        else
          wt[t].state := W_READY;
        endif;
      else
        error "unexpected Retry";
      endif;
    case RSP_ERROR:
      if wt[t].state = W_ACQ then
        if !wt[t].failed then
          FailWriter(t);
        endif;
        WriterLeave(t);
      else
        error "unexpected Error";
      endif;
    else
      error "bad response";
    endswitch;
    Settle();
  end;

  rule "write takes fill data"
    data_in[t].valid
  ==>
  var l: Line;
      fill: Data;
  begin
    l := wt[t].line;
    fill := data_in[t].data;
    data_in[t].valid := false;
    undefine data_in[t].data;
    if wt[t].state = W_ACQ & wt[t].mask != MASK_FULL then
      SendCompAck(l, t);
      if wt[t].failed then
        if wt[t].quarantined then
          cover true "late fill data ends a quarantine";
        endif;
        Push(l, REQ_CLEAN_EVICT, t);
        WriterLeave(t);
      else
        for b: Byte do
          if !InMask(wt[t].mask, b) then
            wt[t].data[b] := fill[b];
          endif;
        endfor;
        wt[t].state := W_HELD;
      endif;
    else
      error "unexpected fill data";
    endif;
    Settle();
  end;
endruleset;

-- Read tracker

ruleset r: ReadId do
  rule "read issues ReadShared"
    rt[r].state = R_ISSUE & CanPush(rt[r].line)
  ==>
  begin
    assert !rt[r].failed "failed read issues";
    Push(rt[r].line, REQ_READ_SHARED, r + WRITERS);
    rt[r].state := R_ACQ;
  end;

  rule "read sends CleanEvict"
    rt[r].state = R_LIN & CanPush(rt[r].line)
  ==>
  begin
    Push(rt[r].line, REQ_CLEAN_EVICT, r + WRITERS);
    ReaderLeave(r);
    Settle();
  end;

  rule "read times out"
    timeouts_used < TIMEOUTS & rt[r].state = R_ACQ & !rt[r].quarantined
  ==>
  begin
    timeouts_used := timeouts_used + 1;
    rt[r].quarantined := true;
    rt[r].failed := true;
    FailFollowers(rt[r].line);
    Settle();
  end;

  rule "read takes response"
    rsp_in[r + WRITERS] != RSP_NONE
  ==>
  var op: RspOp;
  begin
    op := rsp_in[r + WRITERS];
    rsp_in[r + WRITERS] := RSP_NONE;
    if rt[r].state = R_ACQ & (op = RSP_RETRY | op = RSP_ERROR) then
      if rt[r].quarantined then
        cover true "late read response ends a quarantine"; -- retries
      endif;
      if rt[r].failed | op = RSP_ERROR then
        ReaderLeave(r);
      else
        rt[r].state := R_ISSUE;
      endif;
    else
      error "unexpected response to a read";
    endif;
    Settle();
  end;

  rule "read takes data"
    data_in[r + WRITERS].valid
  ==>
  var l: Line;
  begin
    l := rt[r].line;
    if rt[r].state = R_ACQ then
      SendCompAck(l, r + WRITERS);
      if rt[r].failed then
        if rt[r].quarantined then
          cover true "late read data ends a quarantine";
        endif;
        Push(l, REQ_CLEAN_EVICT, r + WRITERS);
        data_in[r + WRITERS].valid := false;
        undefine data_in[r + WRITERS].data;
        ReaderLeave(r);
      else
        rt[r].data := data_in[r + WRITERS].data;
        data_in[r + WRITERS].valid := false;
        undefine data_in[r + WRITERS].data;
        if rt[r].fence_valid then
          rt[r].state := R_HAVE;
        else
          Linearize(r);
        endif;
      endif;
    else
      error "unexpected read data";
    endif;
    Settle();
  end;
endruleset;

-- Snoop handler

ruleset l: Line do
  rule "bridge answers snoop"
    snp[l] & !rsp_out[l].snp_valid & !snp_data[l].valid
  ==>
  var h: TrackerId;
      r: ReadId;
      answer: SnoopResp;
  begin
    snp[l] := false;
    answer := SNP_RESP_I;
    if chain[l].count > 0 then
      h := HeadOf(l);
      if IsWriter(h) then
        switch wt[h].state
        case W_READY, W_ACQ:
          -- only requested, or quarantined
        case W_HELD:
          -- uncommitted holder gives ownership back
          wt[h].state := W_READY;
          cover true "uncommitted write gives ownership back"; -- two lines
        case W_COMMIT:
          answer := SNP_RESP_DATA;
          snp_data[l].valid := true;
          snp_data[l].data := wt[h].data;
          for u: WriteId do
            if wt[u].state = W_COPY & wt[u].line = l then
              wt[u].state := W_WAIT;
              cover true "snoop cancels an inheritance copy";
            endif;
          endfor;
          WriterLeave(h);
        case W_WBP:
          if wt[h].snooped then
            error "second snoop to a write-back pending line";
          elsif wt[h].quarantined & QUARANTINED_WBP_ANSWERS_I then
            -- quarantined head answers invalid
          else
            answer := SNP_RESP_DATA;
            snp_data[l].valid := true;
            snp_data[l].data := wt[h].data;
            wt[h].snooped := true;
            cover true "snoop takes data from a write-back pending line";
          endif;
        else
          error "snoop finds an unexpected head";
        endswitch;
      else
        r := ReaderOf(h);
        switch rt[r].state
        case R_ISSUE, R_ACQ:
        case R_HAVE:
          -- speculative copy dropped, read replays
          undefine rt[r].data;
          rt[r].state := R_ISSUE;
          cover true "speculative read replays"; -- two lines
        case R_LIN:
          ReaderLeave(r);
        else
          error "snoop finds an unexpected read head";
        endswitch;
      endif;
    endif;
    rsp_out[l].snp_valid := true;
    rsp_out[l].snp_op := answer;
    Settle();
  end;
endruleset;

-- Home directory

ruleset l: Line do
  rule "home grants acquire"
    home[l].state = H_IDLE & req[l].count > 0
    & req[l].entry[0].op != REQ_WRITE_BACK & req[l].entry[0].op != REQ_CLEAN_EVICT
  ==>
  var t: TrackerId;
      op: ReqOp;
  begin
    t := req[l].entry[0].tid;
    op := req[l].entry[0].op;
    PopRequest(l);
    if home[l].bridge_unique | home[l].bridge_shared then
      error "acquire from the bridge while it holds the line";
    endif;

    -- recall a dirty CPU copy first
    if cpu[l].state = C_M then
      home[l].mem := cpu[l].data;
    endif;
    if op = REQ_READ_SHARED then
      if cpu[l].state != C_I then
        cpu[l].state := C_S;
      endif;
      home[l].bridge_shared := true;
    else
      cpu[l].state := C_I;
      undefine cpu[l].data;
      home[l].bridge_unique := true;
    endif;
    home[l].drop_wb := false;

    if op = REQ_CLAIM_UNIQUE then
      assert rsp_in[t] = RSP_NONE "response slot busy";
      rsp_in[t] := RSP_GRANT;
    else
      assert !data_in[t].valid "data-in slot busy";
      data_in[t].valid := true;
      data_in[t].data := home[l].mem;
    endif;
    home[l].state := H_WAIT_ACK;
    home[l].ack_tid := t;
  end;

  rule "home retries acquire"
    home[l].state = H_IDLE & req[l].count > 0 & retries_used < RETRIES
    & req[l].entry[0].op != REQ_WRITE_BACK & req[l].entry[0].op != REQ_CLEAN_EVICT
  ==>
  begin
    retries_used := retries_used + 1;
    rsp_in[req[l].entry[0].tid] := RSP_RETRY;
    PopRequest(l);
  end;

  rule "home refuses acquire with Error"
    home[l].state = H_IDLE & req[l].count > 0 & errors_used < ERRORS
    & req[l].entry[0].op != REQ_WRITE_BACK & req[l].entry[0].op != REQ_CLEAN_EVICT
  ==>
  begin
    errors_used := errors_used + 1;
    rsp_in[req[l].entry[0].tid] := RSP_ERROR;
    PopRequest(l);
  end;

  rule "home takes WriteBack"
    home[l].state = H_IDLE & req[l].count > 0 & req[l].entry[0].op = REQ_WRITE_BACK
    & wb_data[req[l].entry[0].tid].valid
  ==>
  var t: TrackerId;
  begin
    t := req[l].entry[0].tid;
    PopRequest(l);
    if home[l].bridge_unique then
      home[l].mem := wb_data[t].data;
      home[l].bridge_unique := false;
    elsif home[l].drop_wb then
      -- data already taken by SnpRespData
      cover true "home drops WriteBack data after SnpRespData";
    else
      error "WriteBack from a bridge that does not hold the line";
    endif;
    wb_data[t].valid := false;
    undefine wb_data[t].data;
    rsp_in[t] := RSP_WB_ACK;
  end;

  rule "home takes CleanEvict"
    home[l].state = H_IDLE & req[l].count > 0 & req[l].entry[0].op = REQ_CLEAN_EVICT
  ==>
  begin
    PopRequest(l);
    cover home[l].bridge_unique "unique clean holder sends CleanEvict";
    home[l].bridge_unique := false;
    home[l].bridge_shared := false;
  end;

  rule "home takes CompAck"
    rsp_out[l].ack_valid
  ==>
  begin
    if home[l].state = H_WAIT_ACK & home[l].ack_tid = rsp_out[l].ack_tid then
      home[l].state := H_IDLE;
      undefine home[l].ack_tid;
    else
      error "unexpected CompAck";
    endif;
    rsp_out[l].ack_valid := false;
    undefine rsp_out[l].ack_tid;
  end;

  rule "home takes snoop response"
    rsp_out[l].snp_valid & (rsp_out[l].snp_op = SNP_RESP_I | snp_data[l].valid)
  ==>
  begin
    if home[l].state = H_SNOOP then
      if rsp_out[l].snp_op = SNP_RESP_DATA then
        if !home[l].bridge_unique then
          error "snoop data from a bridge that does not own the line";
        endif;
        home[l].mem := snp_data[l].data;
        home[l].drop_wb := true;
        snp_data[l].valid := false;
        undefine snp_data[l].data;
      endif;
      home[l].bridge_unique := false;
      home[l].bridge_shared := false;

      -- complete the CPU request
      cpu[l].state := C_E;
      cpu[l].data := home[l].mem;
      home[l].state := H_IDLE;
    else
      error "unexpected snoop response";
    endif;
    rsp_out[l].snp_valid := false;
    undefine rsp_out[l].snp_op;
  end;

  -- CPU cache

  rule "CPU read miss"
    cpu[l].state = C_I & home[l].state = H_IDLE & misses_done < MISSES
  ==>
  begin
    misses_done := misses_done + 1;
    if home[l].bridge_unique then
      snp[l] := true;
      home[l].state := H_SNOOP;
    else
      cpu[l].data := home[l].mem;
      if home[l].bridge_shared then
        cpu[l].state := C_S;
      else
        cpu[l].state := C_E;
      endif;
    endif;
  end;

  rule "CPU write miss"
    (cpu[l].state = C_I | cpu[l].state = C_S) & home[l].state = H_IDLE & misses_done < MISSES
  ==>
  begin
    misses_done := misses_done + 1;
    if home[l].bridge_unique | home[l].bridge_shared then
      snp[l] := true;
      home[l].state := H_SNOOP;
    else
      cpu[l].data := home[l].mem;
      cpu[l].state := C_E;
    endif;
  end;

  rule "CPU store"
    (cpu[l].state = C_E | cpu[l].state = C_M) & stores_done < STORES
  ==>
  begin
    stores_done := stores_done + 1;
    for b: Byte do
      cpu[l].data[b] := WRITES + stores_done;
      ghost_line[l][b] := WRITES + stores_done;
    endfor;
    cpu[l].state := C_M;
  end;

  rule "CPU evicts"
    cpu[l].state != C_I & home[l].state = H_IDLE
  ==>
  begin
    if cpu[l].state = C_M then
      home[l].mem := cpu[l].data;
    endif;
    cpu[l].state := C_I;
    undefine cpu[l].data;
  end;
endruleset;

-- Properties

invariant "single writer"
  forall l: Line do
    Owners(l) <= 1 & !((cpu[l].state = C_E | cpu[l].state = C_M) & SharedCopy(l))
  endforall;

invariant "CPU copy matches the latest visible write"
  forall l: Line do
    cpu[l].state = C_I
    | forall b: Byte do cpu[l].data[b] = ghost_line[l][b] endforall
  endforall;

invariant "memory is current when no dirty copy exists"
  forall l: Line do
    DirtyElsewhere(l) | forall b: Byte do home[l].mem[b] = ghost_line[l][b] endforall
  endforall;

invariant "stream order"
  forall l: Line do
    forall b: Byte do
      OrderHolds(ghost_line[l][b])
      & (cpu[l].state = C_I | OrderHolds(cpu[l].data[b]))
    endforall
  endforall;

-- Every bounded run ends here, so a stuck state that is not drained is a deadlock
rule "drained"
  Quiet()
==>
begin
end;

liveness "bridge drains" !CHECK_LIVENESS | Quiet();

