-- Scope engine, L1 epoch and host-window generation protocol, two CUs and two lines

const
  NCU    : 2;
  NWARP  : 2;
  NADDR  : 3;
  NLINE  : 2;
  NBANK  : 2;
  NVAL   : 3;
  PLEN   : 5;
  QDEPTH : 2;
  RDEPTH : 2;
  NMSHR  : 2;
  NMERGE : 2;
  MAXCNT : 3;
  NGEN   : 3;
  WDEPTH : 2;
  HOSTWR : 1;

  -- Addresses 0 and 2 are sectors 0 and 1 of line 0 (bank 0), address 1 is line 1 (bank 1)
  AX : 0;
  AF : 1;
  AQ : 2;

  -- Litmus programs
  T_MP   : 1;
  T_MPF  : 2;
  T_LB   : 3;
  T_WGC  : 4;
  T_LBM  : 5;
  T_SYS  : 6;
  T_GEN  : 7;
  T_MPWG : 8;
  T_PARK : 9;
  NTEST  : 9;

  -- Test selection, 0 explores every program
  TEST : 0;

  -- Rule selection, 1 is the specified protocol
  FIX_WG_RELEASE  : 1;
  FIX_SYS_ORDER   : 1;
  FIX_GEN_REUSE   : 1;
  FIX_LOAD_RECORD : 1;
  FIX_ACQ_LOADS   : 1;

  -- Cover points, reached only by the whole program set
  COVERS : 1;

type
  CuId       : 0..NCU-1;
  WarpId     : 0..NWARP-1;
  AddrId     : 0..NADDR-1;
  LineId     : 0..NLINE-1;
  BankId     : 0..NBANK-1;
  Val        : 0..NVAL-1;
  CoIdx      : 0..NVAL-1;
  CoCount    : 0..NVAL;
  PcId       : 0..PLEN-1;
  PcCount    : 0..PLEN;
  MshrId     : 0..NMSHR-1;
  MshrSel    : 0..NMSHR;
  MergeId    : 0..NMERGE-1;
  MergeCount : 0..NMERGE;
  QIdx       : 0..QDEPTH-1;
  QCount     : 0..QDEPTH;
  RIdx       : 0..RDEPTH-1;
  RCount     : 0..RDEPTH;
  WIdx       : 0..WDEPTH-1;
  WCount     : 0..WDEPTH;
  Epoch      : 0..1;
  AckCount   : 0..MAXCNT;
  Gen        : 0..NGEN-1;
  TestSel    : 0..NTEST;
  TestId     : 1..NTEST;
  HostLeft   : 0..HOSTWR;

  OpKind : enum { OP_NONE, OP_LD, OP_LDACQ, OP_ST, OP_STREL, OP_FREL, OP_FACQ };
  Scope  : enum { SC_WG, SC_DEV, SC_SYS };

  Instr : record
    op    : OpKind;
    addr  : AddrId;
    val   : Val;
    scope : Scope;
  end;

  Mask : array [Val] of boolean;
  View : array [AddrId] of Mask;

  ReqKind : enum { RQ_LOAD, RQ_FILL, RQ_STORE };

  Req : record
    kind  : ReqKind;
    warp  : WarpId;
    pc    : PcId;
    addr  : AddrId;
    val   : Val;
    epoch : Epoch;
    mshr  : MshrId;
  end;

  ReqQueue : record
    cnt : QCount;
    ent : array [QIdx] of Req;
  end;

  RspKind : enum { RS_LOAD, RS_FILL, RS_ACK };

  Rsp : record
    kind  : RspKind;
    warp  : WarpId;
    pc    : PcId;
    addr  : AddrId;
    val   : Val;
    epoch : Epoch;
    mshr  : MshrId;
  end;

  RspQueue : record
    cnt : RCount;
    rsv : RCount;
    ent : array [RIdx] of Rsp;
  end;

  Phase : enum { PH_RUN, PH_LDACQ, PH_FREL, PH_FACQ, PH_SYSREQ, PH_SYSADV };

  -- Queue positions count from the head of the source queue, undefined once granted
  Positions : array [BankId] of QIdx;

  Park : record
    valid : boolean;
    pc    : PcId;
    epoch : Epoch;
    snap  : Positions;
  end;

  MsgView : record
    valid : boolean;
    cu    : CuId;
    scope : Scope;
    view  : View;
  end;

  Warp : record
    pc       : PcCount;
    ph       : Phase;
    epoch    : Epoch;
    cnt      : array [Epoch] of AckCount;
    relEpoch : Epoch;
    llq      : Positions;
    park     : Park;
    -- ghost
    busy     : array [PcId] of boolean;
    res      : array [PcId] of Val;
    need     : array [PcId] of Mask;
    hb       : View;
    relValid : boolean;
    relScope : Scope;
    relView  : View;
    accWg    : View;
    accDev   : View;
  end;

  Merge : record
    warp : WarpId;
    pc   : PcId;
  end;

  Mshr : record
    valid    : boolean;
    addr     : AddrId;
    stale    : boolean;
    filled   : boolean;
    pos      : QIdx;
    waitFor  : MshrId;
    nm       : MergeCount;
    mw       : array [MergeId] of Merge;
    ghostInv : boolean;
  end;

  L1 : record
    valid     : array [AddrId] of boolean;
    data      : array [AddrId] of Val;
    mshr      : array [MshrId] of Mshr;
    holdValid : boolean;
    holdMshr  : MshrId;
    holdVal   : Val;
  end;

  WaitEntry : record
    src : CuId;
    req : Req;
    gen : Gen;
  end;

  WaitList : record
    cnt : WCount;
    ent : array [WIdx] of WaitEntry;
  end;

  Fetch : record
    busy    : boolean;
    gen     : Gen;
    sampled : boolean;
    val     : Val;
  end;

  GState   : enum { G_CUR, G_RETIRED, G_COVERED, G_CLEAN };
  AdvPhase : enum { ADV_IDLE, ADV_WAIT, ADV_CONFIRM };

var
  test     : TestSel;
  warp     : array [CuId] of array [WarpId] of Warp;
  l1       : array [CuId] of L1;
  xreq     : array [CuId] of array [BankId] of ReqQueue;
  xrsp     : array [BankId] of array [CuId] of RspQueue;
  l2data   : array [AddrId] of Val;

  -- host window, one window line per bank at most
  winValid : array [BankId] of boolean;
  winGen   : array [BankId] of Gen;
  fetch    : array [BankId] of Fetch;
  waitl    : array [BankId] of WaitList;
  hostData : array [AddrId] of Val;
  hostLeft : HostLeft;
  gcur     : Gen;
  gstate   : array [Gen] of GState;
  bankGen  : array [BankId] of Gen;
  advPhase : AdvPhase;
  advCu    : CuId;
  advWarp  : WarpId;
  swActive : boolean;
  swPassed : array [BankId] of boolean;

  -- ghost
  co        : array [AddrId] of array [Val] of CoIdx;
  coNext    : array [AddrId] of CoCount;
  msgv      : array [AddrId] of array [Val] of MsgView;
  relFloor  : View;
  hostFloor : View;

-- Addresses and programs

function LineOf(a: AddrId): LineId;
begin
  if a = AF then
    return 1;
  endif;
  return 0;
end;

function BankOf(a: AddrId): BankId;
begin
  return LineOf(a);
end;

function IsWin(a: AddrId): boolean;
begin
  return (test = T_SYS | test = T_GEN) & a = AF;
end;

function Ins(op: OpKind; a: AddrId; v: Val; s: Scope): Instr;
var
  i: Instr;
begin
  i.op := op;
  i.addr := a;
  i.val := v;
  i.scope := s;
  return i;
end;

function Nop(): Instr;
begin
  return Ins(OP_NONE, 0, 0, SC_WG);
end;

function Prog(c: CuId; w: WarpId; p: PcId): Instr;
begin
  switch test
  case T_MP:
    if c = 0 & w = 0 then
      switch p
      case 0: return Ins(OP_ST, AX, 1, SC_WG);
      case 1: return Ins(OP_STREL, AF, 1, SC_DEV);
      endswitch;
    elsif c = 1 & w = 0 then
      switch p
      case 0: return Ins(OP_LDACQ, AF, 0, SC_DEV);
      case 1: return Ins(OP_LD, AX, 0, SC_WG);
      endswitch;
    elsif c = 1 & w = 1 then
      if p = 0 then return Ins(OP_LD, AX, 0, SC_WG); endif;
    endif;

  case T_MPF:
    if c = 0 & w = 0 then
      switch p
      case 0: return Ins(OP_ST, AX, 1, SC_WG);
      case 1: return Ins(OP_FREL, AX, 0, SC_DEV);
      case 2: return Ins(OP_ST, AF, 1, SC_WG);
      endswitch;
    elsif c = 1 & w = 0 then
      switch p
      case 0: return Ins(OP_LD, AF, 0, SC_WG);
      case 1: return Ins(OP_FACQ, AX, 0, SC_DEV);
      case 2: return Ins(OP_LD, AX, 0, SC_WG);
      endswitch;
    elsif c = 1 & w = 1 then
      if p = 0 then return Ins(OP_LD, AX, 0, SC_WG); endif;
    endif;

  case T_LB:
    if c = 0 & w = 0 then
      switch p
      case 0: return Ins(OP_LD, AX, 0, SC_WG);
      case 1: return Ins(OP_STREL, AF, 1, SC_DEV);
      endswitch;
    elsif c = 1 & w = 0 then
      switch p
      case 0: return Ins(OP_LDACQ, AF, 0, SC_DEV);
      case 1: return Ins(OP_ST, AX, 1, SC_WG);
      endswitch;
    endif;

  case T_WGC:
    if c = 0 & w = 0 then
      switch p
      case 0: return Ins(OP_ST, AX, 1, SC_WG);
      case 1: return Ins(OP_STREL, AF, 1, SC_WG);
      endswitch;
    elsif c = 0 & w = 1 then
      switch p
      case 0: return Ins(OP_LDACQ, AF, 0, SC_WG);
      case 1: return Ins(OP_STREL, AF, 2, SC_DEV);
      endswitch;
    elsif c = 1 & w = 0 then
      switch p
      case 0: return Ins(OP_LDACQ, AF, 0, SC_DEV);
      case 1: return Ins(OP_LD, AX, 0, SC_WG);
      endswitch;
    endif;

  case T_LBM:
    if c = 0 & w = 1 then
      if p = 0 then return Ins(OP_LD, AX, 0, SC_WG); endif;
    elsif c = 0 & w = 0 then
      switch p
      case 0: return Ins(OP_LD, AQ, 0, SC_WG);
      case 1: return Ins(OP_LD, AX, 0, SC_WG);
      case 2: return Ins(OP_STREL, AF, 1, SC_DEV);
      endswitch;
    elsif c = 1 & w = 0 then
      switch p
      case 0: return Ins(OP_LDACQ, AF, 0, SC_DEV);
      case 1: return Ins(OP_ST, AQ, 1, SC_WG);
      endswitch;
    endif;

  case T_SYS:
    if c = 0 & w = 0 then
      switch p
      case 0: return Ins(OP_FACQ, AF, 0, SC_SYS);
      case 1: return Ins(OP_LD, AF, 0, SC_WG);
      endswitch;
    elsif c = 0 & w = 1 then
      if p = 0 then return Ins(OP_LD, AF, 0, SC_WG); endif;
    endif;

  case T_GEN:
    if c = 0 & w = 0 then
      switch p
      case 0: return Ins(OP_FACQ, AF, 0, SC_SYS);
      case 1: return Ins(OP_FACQ, AF, 0, SC_SYS);
      case 2: return Ins(OP_FACQ, AF, 0, SC_SYS);
      case 3: return Ins(OP_LD, AF, 0, SC_WG);
      endswitch;
    elsif c = 1 & w = 0 then
      if p = 0 then return Ins(OP_LD, AF, 0, SC_WG); endif;
    endif;

  case T_MPWG:
    if c = 0 & w = 0 then
      switch p
      case 0: return Ins(OP_ST, AX, 1, SC_WG);
      case 1: return Ins(OP_FREL, AX, 0, SC_WG);
      case 2: return Ins(OP_ST, AF, 1, SC_WG);
      endswitch;
    elsif c = 0 & w = 1 then
      switch p
      case 0: return Ins(OP_LD, AF, 0, SC_WG);
      case 1: return Ins(OP_FACQ, AX, 0, SC_WG);
      case 2: return Ins(OP_LD, AX, 0, SC_WG);
      endswitch;
    endif;

  case T_PARK:
    if c = 0 & w = 0 then
      switch p
      case 0: return Ins(OP_ST, AX, 1, SC_WG);
      case 1: return Ins(OP_STREL, AF, 1, SC_DEV);
      case 2: return Ins(OP_ST, AX, 2, SC_WG);
      case 3: return Ins(OP_LD, AF, 0, SC_WG);
      endswitch;
    elsif c = 1 & w = 0 then
      switch p
      case 0: return Ins(OP_LDACQ, AF, 0, SC_DEV);
      case 1: return Ins(OP_LD, AX, 0, SC_DEV);
      endswitch;
    endif;
  endswitch;
  return Nop();
end;

function OpAt(c: CuId; w: WarpId; p: PcId): OpKind;
var
  i: Instr;
begin
  i := Prog(c, w, p);
  return i.op;
end;

function AddrAt(c: CuId; w: WarpId; p: PcId): AddrId;
var
  i: Instr;
begin
  i := Prog(c, w, p);
  return i.addr;
end;

function ScopeAt(c: CuId; w: WarpId; p: PcId): Scope;
var
  i: Instr;
begin
  i := Prog(c, w, p);
  return i.scope;
end;

function ProgLen(c: CuId; w: WarpId): PcCount;
begin
  for p: PcId do
    if OpAt(c, w, p) = OP_NONE then
      return p;
    endif;
  endfor;
  return PLEN;
end;

function Res(c: CuId; w: WarpId; p: PcId): Val;
begin
  return warp[c][w].res[p];
end;

-- Forbidden outcomes of each program
function OutcomeOk(): boolean;
begin
  switch test
  case T_MP, T_MPF:
    return !(Res(1, 0, 0) = 1 & Res(1, 0, ProgLen(1, 0) - 1) = 0);
  case T_LB:
    return !(Res(0, 0, 0) = 1 & Res(1, 0, 0) = 1);
  case T_WGC:
    return !(Res(0, 1, 0) = 1 & Res(1, 0, 0) = 2 & Res(1, 0, 1) = 0);
  case T_LBM:
    return !(Res(0, 0, 0) = 1 & Res(1, 0, 0) = 1);
  case T_SYS:
    return Res(0, 0, 1) = 1;
  case T_MPWG:
    return !(Res(0, 1, 0) = 1 & Res(0, 1, 2) = 0);
  case T_PARK:
    return !(Res(1, 0, 0) = 1 & Res(1, 0, 1) = 0) & Res(0, 0, 3) = 1;
  endswitch;
  return true;
end;

-- Ghost views

procedure Join(var d: View; s: View);
begin
  for a: AddrId do
    for v: Val do
      if s[a][v] then
        d[a][v] := true;
      endif;
    endfor;
  endfor;
end;

procedure ClearView(var d: View);
begin
  for a: AddrId do
    for v: Val do
      d[a][v] := false;
    endfor;
  endfor;
end;

procedure SetMsgView(a: AddrId; v: Val; c: CuId; s: Scope; vw: View);
begin
  msgv[a][v].valid := true;
  msgv[a][v].cu := c;
  msgv[a][v].scope := s;
  msgv[a][v].view := vw;
end;

procedure Perform(a: AddrId; v: Val);
begin
  if !isundefined(co[a][v]) then
    error "two stores wrote one value";
  endif;
  co[a][v] := coNext[a];
  coNext[a] := coNext[a] + 1;
end;

-- Queue positions

procedure Dec(var p: QIdx);
begin
  if !isundefined(p) then
    if p = 0 then
      undefine p;
    else
      p := p - 1;
    endif;
  endif;
end;

function AllGranted(p: Positions): boolean;
begin
  for b: BankId do
    if !isundefined(p[b]) then
      return false;
    endif;
  endfor;
  return true;
end;

procedure ShiftPositions(c: CuId; b: BankId);
begin
  for w: WarpId do
    Dec(warp[c][w].llq[b]);
    if warp[c][w].park.valid then
      Dec(warp[c][w].park.snap[b]);
    endif;
  endfor;
  for m: MshrId do
    if l1[c].mshr[m].valid then
      if BankOf(l1[c].mshr[m].addr) = b then
        Dec(l1[c].mshr[m].pos);
      endif;
    endif;
  endfor;
end;

-- Crossbar

function QueueRoom(c: CuId; b: BankId): boolean;
begin
  return xreq[c][b].cnt < QDEPTH;
end;

procedure Send(c: CuId; k: ReqKind; w: WarpId; p: PcId; a: AddrId; v: Val;
               e: Epoch; m: MshrId; var pos: QIdx);
var
  b: BankId;
  n: QIdx;
begin
  b := BankOf(a);
  assert xreq[c][b].cnt < QDEPTH "request queue overflow";
  n := xreq[c][b].cnt;
  xreq[c][b].ent[n].kind := k;
  xreq[c][b].ent[n].warp := w;
  xreq[c][b].ent[n].pc := p;
  xreq[c][b].ent[n].addr := a;
  xreq[c][b].ent[n].val := v;
  xreq[c][b].ent[n].epoch := e;
  xreq[c][b].ent[n].mshr := m;
  xreq[c][b].cnt := n + 1;
  pos := n;
end;

procedure PopReq(c: CuId; b: BankId);
begin
  for i: QIdx do
    if i + 1 < xreq[c][b].cnt then
      xreq[c][b].ent[i] := xreq[c][b].ent[i + 1];
    endif;
  endfor;
  undefine xreq[c][b].ent[xreq[c][b].cnt - 1];
  xreq[c][b].cnt := xreq[c][b].cnt - 1;
  ShiftPositions(c, b);
end;

procedure Respond(b: BankId; c: CuId; r: Req; v: Val; reserved: boolean);
var
  n: RIdx;
begin
  if reserved then
    xrsp[b][c].rsv := xrsp[b][c].rsv - 1;
  endif;
  assert xrsp[b][c].cnt < RDEPTH "response queue overflow";
  n := xrsp[b][c].cnt;
  switch r.kind
  case RQ_LOAD: xrsp[b][c].ent[n].kind := RS_LOAD;
  case RQ_FILL: xrsp[b][c].ent[n].kind := RS_FILL;
  case RQ_STORE: xrsp[b][c].ent[n].kind := RS_ACK;
  endswitch;
  xrsp[b][c].ent[n].warp := r.warp;
  xrsp[b][c].ent[n].pc := r.pc;
  xrsp[b][c].ent[n].addr := r.addr;
  xrsp[b][c].ent[n].val := v;
  xrsp[b][c].ent[n].epoch := r.epoch;
  xrsp[b][c].ent[n].mshr := r.mshr;
  xrsp[b][c].cnt := n + 1;
end;

procedure PopRsp(b: BankId; c: CuId);
begin
  for i: RIdx do
    if i + 1 < xrsp[b][c].cnt then
      xrsp[b][c].ent[i] := xrsp[b][c].ent[i + 1];
    endif;
  endfor;
  undefine xrsp[b][c].ent[xrsp[b][c].cnt - 1];
  xrsp[b][c].cnt := xrsp[b][c].cnt - 1;
end;

-- L1

procedure Invalidate(c: CuId; a: AddrId);
begin
  l1[c].valid[a] := false;
  for m: MshrId do
    if l1[c].mshr[m].valid & l1[c].mshr[m].addr = a & !l1[c].mshr[m].filled then
      l1[c].mshr[m].stale := true;
      l1[c].mshr[m].ghostInv := true;
    endif;
  endfor;
end;

procedure ClearL1(c: CuId);
begin
  for a: AddrId do
    l1[c].valid[a] := false;
  endfor;
  for m: MshrId do
    if l1[c].mshr[m].valid & !l1[c].mshr[m].filled then
      l1[c].mshr[m].stale := true;
      l1[c].mshr[m].ghostInv := true;
    endif;
  endfor;
end;

function FindMerge(c: CuId; a: AddrId): MshrSel;
var
  r: MshrSel;
begin
  r := NMSHR;
  for m: MshrId do
    if l1[c].mshr[m].valid & l1[c].mshr[m].addr = a & !l1[c].mshr[m].stale
       & !l1[c].mshr[m].filled & l1[c].mshr[m].nm < NMERGE then
      r := m;
    endif;
  endfor;
  return r;
end;

function FindFree(c: CuId): MshrSel;
var
  r: MshrSel;
begin
  r := NMSHR;
  for m: MshrId do
    if !l1[c].mshr[m].valid then
      r := m;
    endif;
  endfor;
  return r;
end;

-- Youngest MSHR of a line, the one that no other MSHR of the line waits for
function LineTail(c: CuId; a: AddrId): MshrSel;
var
  r: MshrSel;
  waited: boolean;
begin
  r := NMSHR;
  for m: MshrId do
    if l1[c].mshr[m].valid then
      if LineOf(l1[c].mshr[m].addr) = LineOf(a) then
        waited := false;
        for n: MshrId do
          if l1[c].mshr[n].valid then
            if !isundefined(l1[c].mshr[n].waitFor) then
              if l1[c].mshr[n].waitFor = m then
                waited := true;
              endif;
            endif;
          endif;
        endfor;
        if !waited then
          r := m;
        endif;
      endif;
    endif;
  endfor;
  return r;
end;

procedure FreeMshr(c: CuId; m: MshrId);
begin
  undefine l1[c].mshr[m];
  l1[c].mshr[m].valid := false;
end;

procedure Install(c: CuId; m: MshrId; v: Val);
var
  a: AddrId;
begin
  a := l1[c].mshr[m].addr;
  l1[c].data[a] := v;
  if !l1[c].mshr[m].stale then
    if l1[c].mshr[m].ghostInv then
      error "fill issued before an invalidation was installed valid";
    endif;
    l1[c].valid[a] := true;
  endif;
  l1[c].mshr[m].filled := true;
end;

procedure Retire(c: CuId; m: MshrId);
begin
  FreeMshr(c, m);
  for n: MshrId do
    if l1[c].mshr[n].valid then
      if !isundefined(l1[c].mshr[n].waitFor) then
        if l1[c].mshr[n].waitFor = m then
          undefine l1[c].mshr[n].waitFor;
        endif;
      endif;
    endif;
  endfor;
end;

-- Load results and the ghost checks on them

function IsLoad(op: OpKind): boolean;
begin
  return op = OP_LD | op = OP_LDACQ;
end;

procedure DeliverLoad(c: CuId; w: WarpId; p: PcId; v: Val);
var
  i: Instr;
  a: AddrId;
  q: Val;
begin
  i := Prog(c, w, p);
  a := i.addr;

  -- value and observation checks
  if isundefined(co[a][v]) then
    error "load returned a value that was never written";
  endif;
  for u: Val do
    if warp[c][w].need[p][u] then
      if isundefined(co[a][u]) then
        error "load returned data older than a store it must observe";
      elsif co[a][u] > co[a][v] then
        error "load returned data older than a store it must observe";
      endif;
    endif;
  endfor;
  for o: PcId do
    if o != p & !isundefined(warp[c][w].res[o]) then
      if IsLoad(OpAt(c, w, o)) & AddrAt(c, w, o) = a then
        q := warp[c][w].res[o];
        if o < p & co[a][q] > co[a][v] then
          error "two loads of one warp observed one address out of order";
        endif;
        if o > p & co[a][v] > co[a][q] then
          error "two loads of one warp observed one address out of order";
        endif;
      endif;
    endif;
  endfor;

  warp[c][w].res[p] := v;
  warp[c][w].busy[p] := false;
  warp[c][w].hb[a][v] := true;

  -- release views carried by the value
  if msgv[a][v].valid then
    if msgv[a][v].cu = c then
      Join(warp[c][w].accWg, msgv[a][v].view);
      Join(warp[c][w].accDev, msgv[a][v].view);
    elsif msgv[a][v].scope != SC_WG then
      Join(warp[c][w].accDev, msgv[a][v].view);
    endif;
  endif;

  -- load-acquire completion
  if i.op = OP_LDACQ then
    assert warp[c][w].ph = PH_LDACQ & warp[c][w].pc = p "load-acquire out of step";
    if i.scope = SC_WG then
      if msgv[a][v].valid then
        if msgv[a][v].cu = c then
          Join(warp[c][w].hb, msgv[a][v].view);
        endif;
      endif;
    else
      ClearL1(c);
      if msgv[a][v].valid then
        if msgv[a][v].cu = c | msgv[a][v].scope != SC_WG then
          Join(warp[c][w].hb, msgv[a][v].view);
        endif;
      endif;
    endif;
    warp[c][w].ph := PH_RUN;
    warp[c][w].pc := p + 1;
  endif;
end;

procedure DeliverAck(c: CuId; w: WarpId; p: PcId; e: Epoch);
var
  i: Instr;
begin
  i := Prog(c, w, p);
  warp[c][w].cnt[e] := warp[c][w].cnt[e] - 1;
  warp[c][w].busy[p] := false;
  if i.op = OP_STREL then
    Join(relFloor, msgv[i.addr][i.val].view);
  endif;
end;

-- Generation

function NextGen(g: Gen): Gen;
begin
  if g = NGEN - 1 then
    return 0;
  endif;
  return g + 1;
end;

function Reusable(g: Gen): boolean;
begin
  if gstate[g] != G_CLEAN then
    return false;
  endif;
  for b: BankId do
    if fetch[b].busy then
      if fetch[b].gen = g then
        return false;
      endif;
    endif;
  endfor;
  return true;
end;

function AllBanksCurrent(): boolean;
begin
  for b: BankId do
    if bankGen[b] != gcur then
      return false;
    endif;
  endfor;
  return true;
end;

-- Warp issue

function ParkConflict(c: CuId; w: WarpId; a: AddrId): boolean;
var
  pa: AddrId;
begin
  if !warp[c][w].park.valid then
    return false;
  endif;
  pa := AddrAt(c, w, warp[c][w].park.pc);
  return LineOf(pa) = LineOf(a);
end;

function IsFullRelease(i: Instr): boolean;
begin
  return i.scope != SC_WG | FIX_WG_RELEASE = 1;
end;

function CanIssue(c: CuId; w: WarpId): boolean;
var
  i: Instr;
  b: BankId;
begin
  if warp[c][w].ph != PH_RUN | warp[c][w].pc >= PLEN then
    return false;
  endif;
  i := Prog(c, w, warp[c][w].pc);
  b := BankOf(i.addr);
  switch i.op
  case OP_NONE:
    return false;
  case OP_LD, OP_LDACQ:
    if ParkConflict(c, w, i.addr) then
      return false;
    endif;
    if i.scope != SC_WG then
      return QueueRoom(c, b);
    endif;
    if l1[c].valid[i.addr] then
      return true;
    endif;
    if FindMerge(c, i.addr) != NMSHR then
      return true;
    endif;
    return FindFree(c) != NMSHR & QueueRoom(c, b);
  case OP_ST:
    return !ParkConflict(c, w, i.addr) & QueueRoom(c, b);
  case OP_STREL:
    if warp[c][w].park.valid then
      return false;
    endif;
    if IsFullRelease(i) then
      return true;
    endif;
    return QueueRoom(c, b);
  case OP_FREL:
    return !warp[c][w].park.valid;
  case OP_FACQ:
    return true;
  endswitch;
  return false;
end;

procedure FlipEpoch(c: CuId; w: WarpId);
var
  e: Epoch;
begin
  e := 1 - warp[c][w].epoch;
  if warp[c][w].cnt[e] != 0 then
    error "epoch flipped into a busy counter";
  endif;
  warp[c][w].epoch := e;
end;

procedure SendStore(c: CuId; w: WarpId; p: PcId; a: AddrId; v: Val);
var
  pos: QIdx;
  e: Epoch;
begin
  e := warp[c][w].epoch;
  Send(c, RQ_STORE, w, p, a, v, e, 0, pos);
  if warp[c][w].cnt[e] = MAXCNT then
    error "acknowledgment counter overflow";
  endif;
  warp[c][w].cnt[e] := warp[c][w].cnt[e] + 1;
  Invalidate(c, a);
end;

procedure AcquireFenceBody(c: CuId; w: WarpId; i: Instr);
begin
  if i.scope = SC_SYS then
    if FIX_SYS_ORDER = 0 then
      ClearL1(c);
    endif;
    warp[c][w].ph := PH_SYSREQ;
  else
    ClearL1(c);
    Join(warp[c][w].hb, warp[c][w].accDev);
    warp[c][w].ph := PH_RUN;
    warp[c][w].pc := warp[c][w].pc + 1;
  endif;
end;

procedure Issue(c: CuId; w: WarpId);
var
  p: PcId;
  i: Instr;
  a: AddrId;
  b: BankId;
  m: MshrId;
  sel: MshrSel;
  pos: QIdx;
  e: Epoch;
begin
  p := warp[c][w].pc;
  i := Prog(c, w, p);
  a := i.addr;
  b := BankOf(a);

  switch i.op
  case OP_LD, OP_LDACQ:
    warp[c][w].busy[p] := true;
    warp[c][w].need[p] := warp[c][w].hb[a];
    if i.op = OP_LDACQ then
      warp[c][w].ph := PH_LDACQ;
    else
      warp[c][w].pc := p + 1;
    endif;

    if i.scope != SC_WG then
      -- bypass load
      Send(c, RQ_LOAD, w, p, a, 0, 0, 0, pos);
      warp[c][w].llq[b] := pos;
      Invalidate(c, a);
    elsif l1[c].valid[a] then
      -- hit, ordered at once
      DeliverLoad(c, w, p, l1[c].data[a]);
    else
      sel := FindMerge(c, a);
      if sel != NMSHR then
        m := sel;
        l1[c].mshr[m].mw[l1[c].mshr[m].nm].warp := w;
        l1[c].mshr[m].mw[l1[c].mshr[m].nm].pc := p;
        l1[c].mshr[m].nm := l1[c].mshr[m].nm + 1;
        if FIX_LOAD_RECORD = 1 then
          if !isundefined(l1[c].mshr[m].pos) then
            if isundefined(warp[c][w].llq[b]) then
              warp[c][w].llq[b] := l1[c].mshr[m].pos;
            elsif l1[c].mshr[m].pos > warp[c][w].llq[b] then
              warp[c][w].llq[b] := l1[c].mshr[m].pos;
            endif;
          endif;
        elsif isundefined(l1[c].mshr[m].pos) then
          undefine warp[c][w].llq[b];
        else
          warp[c][w].llq[b] := l1[c].mshr[m].pos;
        endif;
      else
        m := FindFree(c);
        sel := LineTail(c, a);
        if sel != NMSHR then
          l1[c].mshr[m].waitFor := sel;
        endif;
        l1[c].mshr[m].valid := true;
        l1[c].mshr[m].addr := a;
        l1[c].mshr[m].stale := false;
        l1[c].mshr[m].filled := false;
        l1[c].mshr[m].nm := 1;
        l1[c].mshr[m].mw[0].warp := w;
        l1[c].mshr[m].mw[0].pc := p;
        l1[c].mshr[m].ghostInv := false;
        Send(c, RQ_FILL, 0, 0, a, 0, 0, m, pos);
        l1[c].mshr[m].pos := pos;
        warp[c][w].llq[b] := pos;
      endif;
    endif;

  case OP_ST:
    warp[c][w].busy[p] := true;
    warp[c][w].hb[a][i.val] := true;
    msgv[a][i.val].valid := warp[c][w].relValid;
    if warp[c][w].relValid then
      SetMsgView(a, i.val, c, warp[c][w].relScope, warp[c][w].relView);
    endif;
    SendStore(c, w, p, a, i.val);
    warp[c][w].pc := p + 1;

  case OP_STREL:
    warp[c][w].busy[p] := true;
    warp[c][w].hb[a][i.val] := true;
    SetMsgView(a, i.val, c, i.scope, warp[c][w].hb);
    if IsFullRelease(i) then
      e := warp[c][w].epoch;
      FlipEpoch(c, w);
      warp[c][w].park.valid := true;
      warp[c][w].park.pc := p;
      warp[c][w].park.epoch := e;
      warp[c][w].park.snap := warp[c][w].llq;
    else
      -- release completes at once
      SendStore(c, w, p, a, i.val);
    endif;
    warp[c][w].pc := p + 1;

  case OP_FREL:
    if IsFullRelease(i) then
      warp[c][w].relEpoch := warp[c][w].epoch;
      FlipEpoch(c, w);
      warp[c][w].ph := PH_FREL;
    else
      warp[c][w].relValid := true;
      warp[c][w].relScope := i.scope;
      warp[c][w].relView := warp[c][w].hb;
      Join(relFloor, warp[c][w].hb);
      warp[c][w].pc := p + 1;
    endif;

  case OP_FACQ:
    if i.scope = SC_WG then
      Join(warp[c][w].hb, warp[c][w].accWg);
      warp[c][w].pc := p + 1;
    else
      Join(warp[c][w].hb, relFloor);
      if i.scope = SC_SYS then
        Join(warp[c][w].hb, hostFloor);
      endif;
      if FIX_ACQ_LOADS = 1 then
        warp[c][w].ph := PH_FACQ;
      else
        AcquireFenceBody(c, w, i);
      endif;
    endif;
  endswitch;
end;

-- Bank side

procedure WinMiss(b: BankId; a: AddrId);
begin
  winValid[b] := false;
  undefine winGen[b];
  undefine l2data[a];
  fetch[b].busy := true;
  fetch[b].gen := bankGen[b];
  fetch[b].sampled := false;
end;

procedure Append(b: BankId; c: CuId; r: Req);
var
  n: WIdx;
begin
  assert waitl[b].cnt < WDEPTH "wait list overflow";
  n := waitl[b].cnt;
  waitl[b].ent[n].src := c;
  waitl[b].ent[n].req := r;
  waitl[b].ent[n].gen := bankGen[b];
  waitl[b].cnt := n + 1;
  xrsp[b][c].rsv := xrsp[b][c].rsv + 1;
end;

procedure PopWait(b: BankId);
begin
  for i: WIdx do
    if i + 1 < waitl[b].cnt then
      waitl[b].ent[i] := waitl[b].ent[i + 1];
    endif;
  endfor;
  undefine waitl[b].ent[waitl[b].cnt - 1];
  waitl[b].cnt := waitl[b].cnt - 1;
end;

function Done(): boolean;
begin
  if test = 0 then
    return false;
  endif;
  for c: CuId do
    for w: WarpId do
      if warp[c][w].pc != ProgLen(c, w) | warp[c][w].ph != PH_RUN | warp[c][w].park.valid then
        return false;
      endif;
    endfor;
    for b: BankId do
      if xreq[c][b].cnt != 0 | xrsp[b][c].cnt != 0 | xrsp[b][c].rsv != 0 then
        return false;
      endif;
    endfor;
    for m: MshrId do
      if l1[c].mshr[m].valid then
        return false;
      endif;
    endfor;
    if l1[c].holdValid then
      return false;
    endif;
  endfor;
  for b: BankId do
    if waitl[b].cnt != 0 | fetch[b].busy then
      return false;
    endif;
  endfor;
  return advPhase = ADV_IDLE;
end;

function AllAnswered(): boolean;
begin
  for c: CuId do
    for w: WarpId do
      for e: Epoch do
        if warp[c][w].cnt[e] != 0 then
          return false;
        endif;
      endfor;
      for p: PcId do
        if warp[c][w].busy[p] then
          return false;
        endif;
      endfor;
    endfor;
  endfor;
  return true;
end;

-- Initial state

procedure InitTest(t: TestId);
begin
  test := t;
  for c: CuId do
    for w: WarpId do
      warp[c][w].pc := 0;
      warp[c][w].ph := PH_RUN;
      warp[c][w].epoch := 0;
      warp[c][w].cnt[0] := 0;
      warp[c][w].cnt[1] := 0;
      warp[c][w].park.valid := false;
      for p: PcId do
        warp[c][w].busy[p] := false;
      endfor;
      ClearView(warp[c][w].hb);
      ClearView(warp[c][w].accWg);
      ClearView(warp[c][w].accDev);
      warp[c][w].relValid := false;
    endfor;
    for a: AddrId do
      l1[c].valid[a] := false;
    endfor;
    for m: MshrId do
      l1[c].mshr[m].valid := false;
    endfor;
    l1[c].holdValid := false;
    for b: BankId do
      xreq[c][b].cnt := 0;
      xrsp[b][c].cnt := 0;
      xrsp[b][c].rsv := 0;
    endfor;
  endfor;

  for a: AddrId do
    l2data[a] := 0;
    coNext[a] := 1;
    co[a][0] := 0;
    for v: Val do
      msgv[a][v].valid := false;
    endfor;
  endfor;
  ClearView(relFloor);
  ClearView(hostFloor);

  gcur := 0;
  gstate[0] := G_CUR;
  for g: Gen do
    if g != 0 then
      gstate[g] := G_CLEAN;
    endif;
  endfor;
  for b: BankId do
    bankGen[b] := 0;
    winValid[b] := false;
    fetch[b].busy := false;
    waitl[b].cnt := 0;
    swPassed[b] := false;
  endfor;
  advPhase := ADV_IDLE;
  swActive := false;
  hostLeft := 0;

  if t = T_SYS then
    -- host wrote 1 and released it, L2 still holds 0 at the current generation
    winValid[1] := true;
    winGen[1] := 0;
    hostData[AF] := 1;
    co[AF][1] := 1;
    coNext[AF] := 2;
    hostFloor[AF][1] := true;
  elsif t = T_GEN then
    undefine l2data[AF];
    hostData[AF] := 0;
    hostLeft := HOSTWR;
  endif;
end;

procedure ResetAll();
begin
  undefine warp;
  undefine l1;
  undefine xreq;
  undefine xrsp;
  undefine l2data;
  undefine winValid;
  undefine winGen;
  undefine fetch;
  undefine waitl;
  undefine hostData;
  undefine hostLeft;
  undefine gcur;
  undefine gstate;
  undefine bankGen;
  undefine advPhase;
  undefine advCu;
  undefine advWarp;
  undefine swActive;
  undefine swPassed;
  undefine co;
  undefine coNext;
  undefine msgv;
  undefine relFloor;
  undefine hostFloor;
  test := 0;
end;

startstate "reset"
begin
  ResetAll();
end;

ruleset t: TestId do
  rule "pick program"
    test = 0 & (TEST = 0 | TEST = t)
  ==>
  begin
    InitTest(t);
  end;
end;

-- Warps

ruleset c: CuId; w: WarpId do
  rule "warp issues"
    test != 0 & CanIssue(c, w)
  ==>
  begin
    Issue(c, w);
  end;

  rule "parked store-release issues"
    test != 0 & warp[c][w].park.valid
    & warp[c][w].cnt[warp[c][w].park.epoch] = 0
    & AllGranted(warp[c][w].park.snap)
    & QueueRoom(c, BankOf(AddrAt(c, w, warp[c][w].park.pc)))
  ==>
  var
    i: Instr;
  begin
    i := Prog(c, w, warp[c][w].park.pc);
    SendStore(c, w, warp[c][w].park.pc, i.addr, i.val);
    undefine warp[c][w].park;
    warp[c][w].park.valid := false;
  end;

  rule "release fence completes"
    test != 0 & warp[c][w].ph = PH_FREL
    & warp[c][w].cnt[warp[c][w].relEpoch] = 0
    & AllGranted(warp[c][w].llq)
  ==>
  begin
    warp[c][w].relValid := true;
    warp[c][w].relScope := ScopeAt(c, w, warp[c][w].pc);
    warp[c][w].relView := warp[c][w].hb;
    Join(relFloor, warp[c][w].hb);
    undefine warp[c][w].relEpoch;
    warp[c][w].ph := PH_RUN;
    warp[c][w].pc := warp[c][w].pc + 1;
  end;

  rule "acquire fence older loads ordered"
    test != 0 & warp[c][w].ph = PH_FACQ & AllGranted(warp[c][w].llq)
  ==>
  begin
    AcquireFenceBody(c, w, Prog(c, w, warp[c][w].pc));
  end;

  rule "system acquire requests advance"
    test != 0 & warp[c][w].ph = PH_SYSREQ & advPhase = ADV_IDLE
  ==>
  begin
    advPhase := ADV_WAIT;
    advCu := c;
    advWarp := w;
    warp[c][w].ph := PH_SYSADV;
  end;

  rule "system acquire completes"
    test != 0 & warp[c][w].ph = PH_SYSADV & advPhase = ADV_CONFIRM
    & advCu = c & advWarp = w & AllBanksCurrent()
  ==>
  begin
    if FIX_SYS_ORDER = 1 then
      ClearL1(c);
    endif;
    Join(warp[c][w].hb, warp[c][w].accDev);
    advPhase := ADV_IDLE;
    undefine advCu;
    undefine advWarp;
    warp[c][w].ph := PH_RUN;
    warp[c][w].pc := warp[c][w].pc + 1;
  end;
end;

-- L1 fills and replays

ruleset c: CuId; m: MshrId do
  rule "MSHR replays a merged load"
    test != 0 & l1[c].mshr[m].valid & l1[c].mshr[m].filled
  ==>
  var
    mw: Merge;
  begin
    mw := l1[c].mshr[m].mw[0];
    for k: MergeId do
      if k + 1 < l1[c].mshr[m].nm then
        l1[c].mshr[m].mw[k] := l1[c].mshr[m].mw[k + 1];
      endif;
    endfor;
    undefine l1[c].mshr[m].mw[l1[c].mshr[m].nm - 1];
    l1[c].mshr[m].nm := l1[c].mshr[m].nm - 1;
    DeliverLoad(c, mw.warp, mw.pc, l1[c].data[l1[c].mshr[m].addr]);
    if l1[c].mshr[m].nm = 0 then
      Retire(c, m);
    endif;
  end;
end;

ruleset c: CuId do
  rule "holding buffer installs"
    test != 0 & l1[c].holdValid & isundefined(l1[c].mshr[l1[c].holdMshr].waitFor)
  ==>
  begin
    Install(c, l1[c].holdMshr, l1[c].holdVal);
    l1[c].holdValid := false;
    undefine l1[c].holdMshr;
    undefine l1[c].holdVal;
  end;
end;

-- Responses arriving at the tiles

function Head(b: BankId; c: CuId): Rsp;
begin
  return xrsp[b][c].ent[0];
end;

function HeadKind(b: BankId; c: CuId): RspKind;
begin
  return xrsp[b][c].ent[0].kind;
end;

function ExpectLoad(c: CuId; r: Rsp): boolean;
var
  i: Instr;
begin
  i := Prog(c, r.warp, r.pc);
  return warp[c][r.warp].busy[r.pc] & IsLoad(i.op) & i.scope != SC_WG;
end;

function ExpectAck(c: CuId; r: Rsp): boolean;
var
  i: Instr;
begin
  i := Prog(c, r.warp, r.pc);
  return warp[c][r.warp].busy[r.pc] & (i.op = OP_ST | i.op = OP_STREL)
         & warp[c][r.warp].cnt[r.epoch] > 0;
end;

function ExpectFill(c: CuId; r: Rsp): boolean;
begin
  return l1[c].mshr[r.mshr].valid & !l1[c].mshr[r.mshr].filled;
end;

ruleset b: BankId; c: CuId do
  rule "load data reaches warp"
    test != 0 & xrsp[b][c].cnt > 0 & !l1[c].holdValid
    & HeadKind(b, c) = RS_LOAD & ExpectLoad(c, Head(b, c))
  ==>
  var
    r: Rsp;
  begin
    r := Head(b, c);
    PopRsp(b, c);
    DeliverLoad(c, r.warp, r.pc, r.val);
  end;

  rule "unexpected load data"
    test != 0 & xrsp[b][c].cnt > 0 & !l1[c].holdValid
    & HeadKind(b, c) = RS_LOAD & !ExpectLoad(c, Head(b, c))
  ==>
  begin
    error "load data for a request that is not outstanding";
  end;

  rule "acknowledgment reaches warp"
    test != 0 & xrsp[b][c].cnt > 0 & !l1[c].holdValid
    & HeadKind(b, c) = RS_ACK & ExpectAck(c, Head(b, c))
  ==>
  var
    r: Rsp;
  begin
    r := Head(b, c);
    PopRsp(b, c);
    DeliverAck(c, r.warp, r.pc, r.epoch);
  end;

  rule "unexpected acknowledgment"
    test != 0 & xrsp[b][c].cnt > 0 & !l1[c].holdValid
    & HeadKind(b, c) = RS_ACK & !ExpectAck(c, Head(b, c))
  ==>
  begin
    error "acknowledgment for a store that is not outstanding";
  end;

  rule "fill reaches L1"
    test != 0 & xrsp[b][c].cnt > 0 & !l1[c].holdValid
    & HeadKind(b, c) = RS_FILL & ExpectFill(c, Head(b, c))
  ==>
  var
    r: Rsp;
  begin
    r := Head(b, c);
    PopRsp(b, c);
    if isundefined(l1[c].mshr[r.mshr].waitFor) then
      Install(c, r.mshr, r.val);
    else
      -- an older MSHR of the line still replays from the way
      l1[c].holdValid := true;
      l1[c].holdMshr := r.mshr;
      l1[c].holdVal := r.val;
    endif;
  end;

  rule "unexpected fill"
    test != 0 & xrsp[b][c].cnt > 0 & !l1[c].holdValid
    & HeadKind(b, c) = RS_FILL & !ExpectFill(c, Head(b, c))
  ==>
  begin
    error "fill for an MSHR that is not pending";
  end;
end;

-- L2 banks

function GrantOk(c: CuId; b: BankId): boolean;
var
  r: Req;
begin
  if xreq[c][b].cnt = 0 then
    return false;
  endif;
  if xrsp[b][c].cnt + xrsp[b][c].rsv >= RDEPTH then
    return false;
  endif;
  r := xreq[c][b].ent[0];
  if IsWin(r.addr) & r.kind != RQ_STORE then
    return waitl[b].cnt < WDEPTH;
  endif;
  return true;
end;

ruleset c: CuId; b: BankId do
  rule "bank takes request"
    test != 0 & GrantOk(c, b)
  ==>
  var
    r: Req;
  begin
    r := xreq[c][b].ent[0];
    PopReq(c, b);
    if IsWin(r.addr) then
      if r.kind = RQ_STORE then
        error "stores to the host window are outside this model";
      elsif waitl[b].cnt > 0 | fetch[b].busy then
        Append(b, c, r);
      elsif winValid[b] & winGen[b] = bankGen[b] then
        Respond(b, c, r, l2data[r.addr], false);
      else
        WinMiss(b, r.addr);
        Append(b, c, r);
      endif;
    else
      if r.kind = RQ_STORE then
        l2data[r.addr] := r.val;
        Perform(r.addr, r.val);
        Respond(b, c, r, 0, false);
      else
        Respond(b, c, r, l2data[r.addr], false);
      endif;
    endif;
  end;
end;

ruleset b: BankId do
  rule "waiting window request looks up"
    test != 0 & waitl[b].cnt > 0 & !fetch[b].busy
  ==>
  var
    e: WaitEntry;
  begin
    e := waitl[b].ent[0];
    if winValid[b] & (winGen[b] = e.gen | winGen[b] = bankGen[b]) then
      PopWait(b);
      Respond(b, e.src, e.req, l2data[e.req.addr], true);
    else
      WinMiss(b, e.req.addr);
      waitl[b].ent[0].gen := bankGen[b];
    endif;
  end;

  rule "host serves window fetch"
    test != 0 & fetch[b].busy & !fetch[b].sampled
  ==>
  begin
    fetch[b].val := hostData[AF];
    fetch[b].sampled := true;
  end;

  rule "window fill installs"
    test != 0 & fetch[b].busy & fetch[b].sampled
  ==>
  var
    g: Gen;
  begin
    g := fetch[b].gen;
    winValid[b] := true;
    winGen[b] := g;
    l2data[AF] := fetch[b].val;
    undefine fetch[b];
    fetch[b].busy := false;
    if FIX_GEN_REUSE = 1 & g != gcur then
      gstate[g] := G_RETIRED;
    endif;
  end;

  rule "bank takes new generation"
    test != 0 & advPhase = ADV_CONFIRM & bankGen[b] != gcur
  ==>
  begin
    bankGen[b] := gcur;
  end;

  rule "scrubber passes bank"
    test != 0 & swActive & !swPassed[b]
  ==>
  begin
    if winValid[b] & winGen[b] != bankGen[b] then
      winValid[b] := false;
      undefine winGen[b];
      undefine l2data[AF];
    endif;
    swPassed[b] := true;
  end;
end;

-- Host and generation counter

rule "host writes window line"
  test != 0 & hostLeft > 0
==>
var
  v: Val;
begin
  v := hostData[AF] + 1;
  hostData[AF] := v;
  Perform(AF, v);
  hostFloor[AF][v] := true;
  hostLeft := hostLeft - 1;
end;

rule "generation advances"
  test != 0 & advPhase = ADV_WAIT & Reusable(NextGen(gcur))
==>
begin
  gstate[gcur] := G_RETIRED;
  gcur := NextGen(gcur);
  gstate[gcur] := G_CUR;
  advPhase := ADV_CONFIRM;
end;

rule "sweep starts"
  test != 0 & !swActive & advPhase != ADV_CONFIRM
  & exists g: Gen do gstate[g] = G_RETIRED endexists
==>
begin
  for g: Gen do
    if gstate[g] = G_RETIRED then
      gstate[g] := G_COVERED;
    endif;
  endfor;
  for b: BankId do
    swPassed[b] := false;
  endfor;
  swActive := true;
end;

rule "sweep finishes"
  test != 0 & swActive & forall b: BankId do swPassed[b] endforall
==>
begin
  for g: Gen do
    if gstate[g] = G_COVERED then
      gstate[g] := G_CLEAN;
    endif;
  endfor;
  for b: BankId do
    swPassed[b] := false;
  endfor;
  swActive := false;
end;

rule "program finished"
  Done()
==>
begin
  ResetAll();
end;

invariant "forbidden litmus outcome"
  !Done() | OutcomeOk();

invariant "request without exactly one response"
  !Done() | AllAnswered();

liveness "program completes"
  Done();

cover "load merged into a pending MSHR"
  COVERS = 0 | (test != 0 & exists c: CuId do exists m: MshrId do
    l1[c].mshr[m].valid & l1[c].mshr[m].nm = NMERGE
  endexists endexists);

cover "fill held behind an older MSHR of its line"
  COVERS = 0 | (test != 0 & exists c: CuId do l1[c].holdValid endexists);

cover "stale fill replays to its merged loads"
  COVERS = 0 | (test != 0 & exists c: CuId do exists m: MshrId do
    l1[c].mshr[m].valid & l1[c].mshr[m].filled & l1[c].mshr[m].stale
  endexists endexists);

cover "parked store-release waits while a younger store is outstanding"
  COVERS = 0 | (test != 0 & exists c: CuId do exists w: WarpId do
    warp[c][w].park.valid & warp[c][w].cnt[warp[c][w].epoch] > 0
  endexists endexists);

cover "release waits for an older load grant"
  COVERS = 0 | (test != 0 & exists c: CuId do exists w: WarpId do
    (warp[c][w].ph = PH_FREL & !AllGranted(warp[c][w].llq))
    | (warp[c][w].park.valid & !AllGranted(warp[c][w].park.snap))
  endexists endexists);

cover "window fetch outstanding for a retired generation"
  COVERS = 0 | (test != 0 & exists b: BankId do fetch[b].busy & fetch[b].gen != gcur endexists);

cover "advance waits for a sweep"
  COVERS = 0 | (test != 0 & advPhase = ADV_WAIT & !Reusable(NextGen(gcur)));
