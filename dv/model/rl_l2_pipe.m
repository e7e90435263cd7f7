-- L2 bank tag pipeline P0 to P5, one set, cycle by cycle

const
  NSRC   : 2;
  NLINE  : 3;
  NWAY   : 2;
  NWORD  : 2;
  NV     : 4;
  NMSHR  : 2;
  NRQ    : 3;
  NPAY   : 2;
  RDEPTH : 2;
  PLEN   : 4;
  NREQ   : 8;

  LA : 0;
  LB : 1;
  LC : 2;

  -- Request programs
  T_ORDER   : 1;
  T_EVICT   : 2;
  T_HOT     : 3;
  T_WORDS   : 4;
  T_SIZES   : 5;
  T_CAS     : 6;
  T_VICTIM  : 7;
  T_PRESS   : 8;
  NTEST     : 8;

  -- Test selection, 0 explores every program
  TEST : 0;

  -- Rule selection, 1 is the specified pipeline
  FIX_ATOMIC_FWD : 1;

  -- Progress check, too slow for the whole program set
  PROGRESS : 0;

  -- Cover points, reached only by the whole program set
  COVERS : 1;

type
  Src      : 0..NSRC-1;
  Line     : 0..NLINE-1;
  Way      : 0..NWAY-1;
  Word     : 0..NWORD-1;
  Val      : 0..NV-1;
  MshrId   : 0..NMSHR-1;
  RqIdx    : 0..NRQ-1;
  RqCount  : 0..NRQ;
  PayCount : 0..NPAY;
  RCount   : 0..RDEPTH;
  PcId     : 0..PLEN-1;
  PcCount  : 0..PLEN;
  Age      : 0..NREQ-1;
  AgeCount : 0..NREQ;
  Stage    : 1..5;
  TestSel  : 0..NTEST;
  TestId   : 1..NTEST;

  Kind : enum { K_NONE, K_LD, K_ST, K_AT, K_FILL };
  Size : enum { SZ_32, SZ_64 };
  Act  : enum { ACT_NONE, ACT_HIT, ACT_ALLOC_ST, ACT_ALLOC_MISS, ACT_FILL };
  Fwd  : enum { FWD_NONE, FWD_NEXT, FWD_HELD };

  Words : array [Word] of boolean;
  Data  : array [Word] of Val;

  Instr : record
    kind : Kind;
    line : Line;
    mask : Words;
    size : Size;
    val  : Data;
  end;

  Req : record
    kind   : Kind;
    src    : Src;
    pc     : PcId;
    line   : Line;
    age    : Age;
    mshr   : MshrId;
    act    : Act;
    way    : Way;
    wbRes  : boolean;
    img    : Data;
    opnd   : Data;
    reg    : Data;
    fwd    : Fwd;
    fill   : Words;
  end;

  Slot : record
    valid : boolean;
    r     : Req;
  end;

  Pipe : array [Stage] of Slot;

  Tag : record
    valid : boolean;
    line  : Line;
    wv    : Words;
    dirty : boolean;
  end;

  MState : enum { M_ISSUED, M_READY, M_FILLING };

  Mshr : record
    valid : boolean;
    line  : Line;
    way   : Way;
    st    : MState;
    data  : Data;
  end;

  WState : enum { WB_RESERVED, WB_WRITING };

  WbEntry : record
    valid : boolean;
    line  : Line;
    st    : WState;
    mask  : Words;
    data  : Data;
  end;

var
  test    : TestSel;
  pc      : array [Src] of PcCount;
  nextAge : AgeCount;
  pipe    : Pipe;
  tags    : array [Way] of Tag;
  arr     : array [Way] of Data;
  lru     : Way;
  mshr    : array [MshrId] of Mshr;
  wb      : WbEntry;
  rq      : array [RqIdx] of Slot;
  pay     : PayCount;
  rspCnt  : array [Src] of RCount;
  rspRsv  : array [Src] of RCount;
  mem     : array [Line] of Data;

  -- ghost
  ref     : array [Line] of Data;
  done    : array [Src] of array [PcId] of boolean;

-- Programs

function Op(k: Kind; l: Line; m0: boolean; m1: boolean; s: Size; v0: Val; v1: Val): Instr;
var
  i: Instr;
begin
  i.kind := k;
  i.line := l;
  i.mask[0] := m0;
  i.mask[1] := m1;
  i.size := s;
  i.val[0] := v0;
  i.val[1] := v1;
  return i;
end;

function Ld(l: Line; m0: boolean; m1: boolean): Instr;
begin
  return Op(K_LD, l, m0, m1, SZ_32, 0, 0);
end;

function St(l: Line; m0: boolean; m1: boolean; v0: Val; v1: Val): Instr;
begin
  return Op(K_ST, l, m0, m1, SZ_32, v0, v1);
end;

function At32(l: Line; w: Word): Instr;
begin
  return Op(K_AT, l, w = 0, w = 1, SZ_32, 0, 0);
end;

function At64(l: Line): Instr;
begin
  return Op(K_AT, l, true, true, SZ_64, 0, 0);
end;

function Nop(): Instr;
begin
  return Op(K_NONE, 0, false, false, SZ_32, 0, 0);
end;

function Prog(s: Src; p: PcId): Instr;
begin
  switch test
  case T_ORDER:
    if s = 0 then
      switch p
      case 0: return St(LA, true, false, 1, 0);
      case 1: return Ld(LA, true, true);
      case 2: return At32(LA, 1);
      endswitch;
    else
      switch p
      case 0: return Ld(LA, true, true);
      case 1: return St(LA, false, true, 0, 2);
      case 2: return Ld(LA, true, false);
      endswitch;
    endif;

  case T_EVICT:
    if s = 0 then
      switch p
      case 0: return St(LA, true, false, 1, 0);
      case 1: return Ld(LB, true, true);
      case 2: return Ld(LC, false, true);
      case 3: return Ld(LA, true, true);
      endswitch;
    else
      switch p
      case 0: return St(LC, true, false, 2, 0);
      case 1: return Ld(LA, true, false);
      endswitch;
    endif;

  case T_HOT:
    switch p
    case 0, 1: return At32(LA, 0);
    endswitch;

  case T_WORDS:
    if s = 0 then
      switch p
      case 0: return At32(LA, 0);
      case 1: return At32(LA, 1);
      case 2: return At32(LA, 0);
      endswitch;
    else
      if p = 0 then return Ld(LA, true, true); endif;
    endif;

  case T_SIZES:
    if s = 0 then
      switch p
      case 0: return At32(LA, 0);
      case 1: return At64(LA);
      endswitch;
    else
      if p = 0 then return Ld(LA, true, true); endif;
    endif;

  case T_CAS:
    if s = 0 then
      switch p
      case 0: return St(LA, true, false, 1, 0);
      case 1: return At32(LA, 0);
      case 2: return Ld(LA, true, true);
      endswitch;
    else
      switch p
      case 0: return Ld(LB, true, true);
      case 1: return Ld(LC, true, true);
      endswitch;
    endif;

  case T_VICTIM:
    if s = 0 then
      switch p
      case 0: return St(LA, true, false, 1, 0);
      case 1: return Ld(LA, true, false);
      endswitch;
    else
      switch p
      case 0: return Ld(LC, true, true);
      case 1: return Ld(LB, true, true);
      endswitch;
    endif;

  case T_PRESS:
    if s = 0 then
      switch p
      case 0: return St(LA, true, false, 1, 0);
      case 1: return Ld(LB, true, true);
      case 2: return Ld(LC, true, true);
      case 3: return Ld(LA, true, true);
      endswitch;
    else
      switch p
      case 0: return St(LB, false, true, 0, 2);
      case 1: return Ld(LA, false, true);
      endswitch;
    endif;
  endswitch;
  return Nop();
end;

function KindAt(s: Src; p: PcId): Kind;
var
  i: Instr;
begin
  i := Prog(s, p);
  return i.kind;
end;

function LineAt(s: Src; p: PcId): Line;
var
  i: Instr;
begin
  i := Prog(s, p);
  return i.line;
end;

function ProgLen(s: Src): PcCount;
begin
  for p: PcId do
    if KindAt(s, p) = K_NONE then
      return p;
    endif;
  endfor;
  return PLEN;
end;

-- Atomic add of one to the addressed word, or to the 64-bit pair

function AtomicNew(i: Instr; old: Data): Data;
var
  n: Data;
begin
  n := old;
  if i.size = SZ_64 then
    n[0] := (old[0] + 1) % NV;
    if old[0] = NV - 1 then
      n[1] := (old[1] + 1) % NV;
    endif;
  else
    for w: Word do
      if i.mask[w] then
        n[w] := (old[w] + 1) % NV;
      endif;
    endfor;
  endif;
  return n;
end;

-- The one-word result register as the next atomic sees it
function RegOut(i: Instr; n: Data): Data;
var
  g: Data;
begin
  if i.size = SZ_64 then
    g := n;
  else
    g[1] := 0;
    if i.mask[0] then
      g[0] := n[0];
    else
      g[0] := n[1];
    endif;
  endif;
  return g;
end;

function OperandFromReg(i: Instr; g: Data; img: Data): Data;
var
  o: Data;
begin
  o := img;
  if i.size = SZ_64 then
    o := g;
  elsif i.mask[0] then
    o[0] := g[0];
  else
    o[1] := g[0];
  endif;
  return o;
end;

-- Hazards

function SameAccess(a: Req; b: Req): boolean;
var
  ia: Instr;
  ib: Instr;
begin
  ia := Prog(a.src, a.pc);
  ib := Prog(b.src, b.pc);
  return ia.size = ib.size & ia.mask[0] = ib.mask[0] & ia.mask[1] = ib.mask[1];
end;

-- Younger atomic r may run behind older atomic o and take its result
function AtomicPair(o: Req; r: Req): boolean;
begin
  if o.kind != K_AT | r.kind != K_AT | o.act != ACT_HIT then
    return false;
  endif;
  return FIX_ATOMIC_FWD = 0 | SameAccess(o, r);
end;

function Conflict(o: Req; r: Req): boolean;
begin
  if o.kind = K_FILL | o.line != r.line then
    return false;
  endif;
  if o.kind = K_LD & r.kind = K_LD then
    return false;
  endif;
  return !AtomicPair(o, r);
end;

function MshrFor(l: Line): boolean;
begin
  for m: MshrId do
    if mshr[m].valid then
      if mshr[m].line = l then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

function WbFor(l: Line): boolean;
begin
  return wb.valid & wb.line = l;
end;

function OlderQueued(r: Req): boolean;
begin
  for q: RqIdx do
    if rq[q].valid then
      if rq[q].r.line = r.line & rq[q].r.age < r.age then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

function Hazard(cur: Pipe; r: Req): boolean;
begin
  if cur[1].valid then
    if cur[1].r.kind != K_FILL then
      if cur[1].r.age < r.age & Conflict(cur[1].r, r) then
        return true;
      endif;
    endif;
  endif;
  for s: Stage do
    if s >= 3 & cur[s].valid then
      if Conflict(cur[s].r, r) then
        return true;
      endif;
    endif;
  endfor;
  return OlderQueued(r) | MshrFor(r.line) | WbFor(r.line);
end;

-- Tags and victims

-- Returns NWAY when the line is absent
function FindWay(l: Line): 0..NWAY;
var
  f: 0..NWAY;
begin
  f := NWAY;
  for w: Way do
    if tags[w].valid then
      if tags[w].line = l then
        f := w;
      endif;
    endif;
  endfor;
  return f;
end;

function Present(l: Line): boolean;
begin
  for w: Way do
    if tags[w].valid then
      if tags[w].line = l then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

function HasAll(w: Way; i: Instr): boolean;
begin
  for k: Word do
    if i.mask[k] & !tags[w].wv[k] then
      return false;
    endif;
  endfor;
  return true;
end;

function Full(w: Way): boolean;
begin
  return tags[w].wv[0] & tags[w].wv[1];
end;

function WayBusy(cur: Pipe; w: Way): boolean;
begin
  for m: MshrId do
    if mshr[m].valid then
      if mshr[m].way = w then
        return true;
      endif;
    endif;
  endfor;
  for s: Stage do
    if s >= 3 & cur[s].valid then
      if !isundefined(cur[s].r.way) then
        if cur[s].r.way = w then
          return true;
        endif;
      endif;
    endif;
  endfor;
  return false;
end;

-- Returns NWAY when every way is held
function Victim(cur: Pipe): 0..NWAY;
var
  v: 0..NWAY;
begin
  v := NWAY;
  for w: Way do
    if v = NWAY & !tags[w].valid & !WayBusy(cur, w) then
      v := w;
    endif;
  endfor;
  if v = NWAY & !WayBusy(cur, lru) then
    v := lru;
  endif;
  for w: Way do
    if v = NWAY & !WayBusy(cur, w) then
      v := w;
    endif;
  endfor;
  return v;
end;

function FreeMshr(): 0..NMSHR;
var
  f: 0..NMSHR;
begin
  f := NMSHR;
  for m: MshrId do
    if f = NMSHR & !mshr[m].valid then
      f := m;
    endif;
  endfor;
  return f;
end;

procedure Touch(w: Way);
begin
  if NWAY = 2 then
    lru := 1 - w;
  endif;
end;

-- Words that are not valid hold no value, so that states differing only in
-- stale data are one state
procedure DropStale(w: Way);
begin
  for k: Word do
    if !tags[w].wv[k] then
      undefine arr[w][k];
    endif;
  endfor;
end;

-- Replay entries sorted by arrival, so that the slot an entry happens to
-- occupy does not make a new state
procedure SortReplay();
var
  t: Slot;
begin
  for pass: RqIdx do
    for q: RqIdx do
      if q < NRQ - 1 then
        if !rq[q].valid & rq[q + 1].valid then
          t := rq[q];
          rq[q] := rq[q + 1];
          rq[q + 1] := t;
        elsif rq[q].valid & rq[q + 1].valid then
          if rq[q + 1].r.age < rq[q].r.age then
            t := rq[q];
            rq[q] := rq[q + 1];
            rq[q + 1] := t;
          endif;
        endif;
      endif;
    endfor;
  endfor;
end;

-- Replay queue

function InFlight(): 0..5;
var
  n: 0..5;
begin
  n := 0;
  for s: Stage do
    if pipe[s].valid then
      if pipe[s].r.kind != K_FILL then
        n := n + 1;
      endif;
    endif;
  endfor;
  return n;
end;

function RqFree(): RqCount;
var
  n: RqCount;
begin
  n := 0;
  for q: RqIdx do
    if !rq[q].valid then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

procedure ToReplay(r: Req);
var
  f: 0..NRQ;
  e: Req;
begin
  f := NRQ;
  for q: RqIdx do
    if f = NRQ & !rq[q].valid then
      f := q;
    endif;
  endfor;
  if f = NRQ then
    error "replay queue overflow";
  endif;
  undefine e;
  e.kind := r.kind;
  e.src := r.src;
  e.pc := r.pc;
  e.line := r.line;
  e.age := r.age;
  e.act := ACT_NONE;
  rq[f].valid := true;
  rq[f].r := e;
  rspRsv[r.src] := rspRsv[r.src] - 1;
end;

function LineQuiet(l: Line): boolean;
begin
  for s: Stage do
    if pipe[s].valid then
      if pipe[s].r.kind != K_FILL & pipe[s].r.line = l then
        return false;
      endif;
    endif;
  endfor;
  return true;
end;

function Eligible(q: RqIdx): boolean;
var
  r: Req;
begin
  if !rq[q].valid then
    return false;
  endif;
  r := rq[q].r;
  if rspCnt[r.src] + rspRsv[r.src] >= RDEPTH then
    return false;
  endif;
  return !OlderQueued(r) & !MshrFor(r.line) & !WbFor(r.line) & LineQuiet(r.line);
end;

-- Returns NRQ when no entry may leave
function PickReplay(): 0..NRQ;
var
  f: 0..NRQ;
begin
  f := NRQ;
  for q: RqIdx do
    if Eligible(q) then
      if f = NRQ then
        f := q;
      elsif rq[q].r.age < rq[f].r.age then
        f := q;
      endif;
    endif;
  endfor;
  return f;
end;

function CanAccept(s: Src): boolean;
var
  k: Kind;
begin
  if pc[s] >= ProgLen(s) then
    return false;
  endif;
  k := KindAt(s, pc[s]);
  if (k = K_ST | k = K_AT) & pay = NPAY then
    return false;
  endif;
  if rspCnt[s] + rspRsv[s] >= RDEPTH then
    return false;
  endif;
  return RqFree() >= InFlight() + 1;
end;

function ReadyFill(): 0..NMSHR;
var
  f: 0..NMSHR;
begin
  f := NMSHR;
  for m: MshrId do
    if f = NMSHR & mshr[m].valid then
      if mshr[m].st = M_READY then
        f := m;
      endif;
    endif;
  endfor;
  return f;
end;

-- Completion at P5, where the reference memory is updated

procedure CheckLine(l: Line);
var
  w: 0..NWAY;
begin
  w := FindWay(l);
  if w = NWAY then
    return;
  endif;
  for k: Word do
    if tags[w].wv[k] & arr[w][k] != ref[l][k] then
      error "cache holds a value that is not the latest";
    endif;
  endfor;
end;

procedure Complete(r: Req);
var
  i: Instr;
  n: Data;
begin
  if r.kind = K_FILL then
    for k: Word do
      if r.fill[k] then
        arr[r.way][k] := mshr[r.mshr].data[k];
      endif;
    endfor;
    undefine mshr[r.mshr];
    mshr[r.mshr].valid := false;
    CheckLine(r.line);
    return;
  endif;

  i := Prog(r.src, r.pc);
  if done[r.src][r.pc] then
    error "request performed twice";
  endif;
  for p: PcId do
    if p < r.pc & LineAt(r.src, p) = r.line & !done[r.src][p] then
      error "request performed ahead of an older request of its source and line";
    endif;
  endfor;
  done[r.src][r.pc] := true;

  switch r.kind
  case K_LD:
    for k: Word do
      if i.mask[k] & r.img[k] != ref[r.line][k] then
        error "load returned a value that is not the latest";
      endif;
    endfor;
  case K_ST:
    arr[r.way] := r.img;
    DropStale(r.way);
    for k: Word do
      if i.mask[k] then
        ref[r.line][k] := i.val[k];
      endif;
    endfor;
    pay := pay - 1;
  case K_AT:
    for k: Word do
      if i.mask[k] & r.opnd[k] != ref[r.line][k] then
        error "atomic returned an old value that is not the latest";
      endif;
    endfor;
    n := AtomicNew(i, ref[r.line]);
    ref[r.line] := n;
    arr[r.way] := r.img;
    DropStale(r.way);
    pay := pay - 1;
  endswitch;
  CheckLine(r.line);

  rspRsv[r.src] := rspRsv[r.src] - 1;
  rspCnt[r.src] := rspCnt[r.src] + 1;
end;

-- One clock cycle

procedure Cycle(offer: 0..3; win: Src);
var
  cur: Pipe;
  r: Req;
  i: Instr;
  o: Data;
  n: Data;
  w: 0..NWAY;
  v: 0..NWAY;
  m: 0..NMSHR;
  q: 0..NRQ;
  leave2: boolean;
  leave3: boolean;
  s: Src;
  take: boolean;
  nw: Slot;
begin
  cur := pipe;
  leave2 := false;
  leave3 := false;

  -- P3 reads the arrays before the P5 write of this cycle
  if cur[3].valid then
    r := cur[3].r;
    if r.kind = K_LD | r.kind = K_ST then
      r.img := arr[r.way];
      if r.kind = K_LD then
        i := Prog(r.src, r.pc);
        for k: Word do
          if !i.mask[k] then
            undefine r.img[k];
          endif;
        endfor;
      endif;
    elsif r.kind = K_AT & r.act = ACT_HIT then
      if cur[4].valid & AtomicPair(cur[4].r, r) then
        r.fwd := FWD_NEXT;
      elsif cur[5].valid & AtomicPair(cur[5].r, r) then
        r.fwd := FWD_HELD;
        r.img := cur[5].r.img;
        r.reg := cur[5].r.reg;
      else
        r.fwd := FWD_NONE;
        r.img := arr[r.way];
      endif;
    endif;
    if r.wbRes then
      wb.mask := tags[r.way].wv;
      wb.data := arr[r.way];
      wb.st := WB_WRITING;
    endif;
    pipe[3].r := r;
  endif;

  -- P5 writes and responds
  if cur[5].valid then
    Complete(cur[5].r);
  endif;

  -- P4 merges stores and runs the atomic ALU
  if cur[4].valid & cur[4].r.kind != K_FILL then
    r := cur[4].r;
    i := Prog(r.src, r.pc);
    if r.kind = K_ST then
      for k: Word do
        if i.mask[k] then
          r.img[k] := i.val[k];
        endif;
      endfor;
    elsif r.kind = K_AT & r.act = ACT_HIT then
      if r.fwd = FWD_NEXT then
        r.img := cur[5].r.img;
        o := OperandFromReg(i, cur[5].r.reg, r.img);
      elsif r.fwd = FWD_HELD then
        o := OperandFromReg(i, r.reg, r.img);
      else
        o := r.img;
      endif;
      n := AtomicNew(i, o);
      r.opnd := o;
      for k: Word do
        if !i.mask[k] then
          undefine r.opnd[k];
        endif;
      endfor;
      r.reg := RegOut(i, n);
      for k: Word do
        if i.mask[k] then
          r.img[k] := n[k];
        endif;
      endfor;
    endif;
    pipe[4].r := r;
  endif;

  -- P3 writes tag state
  if pipe[3].valid then
    r := pipe[3].r;
    if r.kind != K_FILL then
      i := Prog(r.src, r.pc);
    endif;
    switch r.act
    case ACT_HIT:
      if r.kind = K_ST then
        for k: Word do
          if i.mask[k] then
            tags[r.way].wv[k] := true;
          endif;
        endfor;
        tags[r.way].dirty := true;
      elsif r.kind = K_AT then
        tags[r.way].dirty := true;
      endif;
      Touch(r.way);
    case ACT_ALLOC_ST:
      tags[r.way].valid := true;
      tags[r.way].line := r.line;
      tags[r.way].wv := i.mask;
      tags[r.way].dirty := true;
      Touch(r.way);
      DropStale(r.way);
    case ACT_ALLOC_MISS:
      tags[r.way].valid := true;
      tags[r.way].line := r.line;
      tags[r.way].wv[0] := false;
      tags[r.way].wv[1] := false;
      tags[r.way].dirty := false;
      Touch(r.way);
      DropStale(r.way);
      ToReplay(r);
      leave3 := true;
    case ACT_FILL:
      for k: Word do
        r.fill[k] := !tags[r.way].wv[k];
        tags[r.way].wv[k] := true;
      endfor;
      pipe[3].r := r;
    endswitch;
  endif;

  -- P2 checks hazards and decides, seeing the tag state written above
  if pipe[2].valid & pipe[2].r.kind != K_FILL then
    r := pipe[2].r;
    i := Prog(r.src, r.pc);
    w := FindWay(r.line);
    if Hazard(cur, r) then
      ToReplay(r);
      leave2 := true;
    elsif w != NWAY & (r.kind = K_ST | (r.kind = K_LD & HasAll(w, i)) | (r.kind = K_AT & Full(w))) then
      r.act := ACT_HIT;
      r.way := w;
    elsif w != NWAY then
      -- present but missing words, fetch them into the same way
      m := FreeMshr();
      if m != NMSHR then
        mshr[m].valid := true;
        mshr[m].line := r.line;
        mshr[m].way := w;
        mshr[m].st := M_ISSUED;
      endif;
      ToReplay(r);
      leave2 := true;
    else
      v := Victim(cur);
      m := FreeMshr();
      if v = NWAY then
        ToReplay(r);
        leave2 := true;
      elsif tags[v].valid & tags[v].dirty & wb.valid then
        ToReplay(r);
        leave2 := true;
      elsif r.kind != K_ST & m = NMSHR then
        ToReplay(r);
        leave2 := true;
      else
        r.way := v;
        r.wbRes := false;
        if tags[v].valid & tags[v].dirty then
          wb.valid := true;
          wb.line := tags[v].line;
          wb.st := WB_RESERVED;
          r.wbRes := true;
        endif;
        if r.kind = K_ST then
          r.act := ACT_ALLOC_ST;
        else
          r.act := ACT_ALLOC_MISS;
          mshr[m].valid := true;
          mshr[m].line := r.line;
          mshr[m].way := v;
          mshr[m].st := M_ISSUED;
        endif;
      endif;
    endif;
    if !leave2 then
      pipe[2].r := r;
    endif;
  endif;

  -- P0 picks a fill, then the oldest eligible replay, then a new request
  undefine nw;
  nw.valid := false;
  m := ReadyFill();
  q := PickReplay();
  if m != NMSHR then
    undefine r;
    r.kind := K_FILL;
    r.line := mshr[m].line;
    r.mshr := m;
    r.way := mshr[m].way;
    r.act := ACT_FILL;
    r.wbRes := false;
    mshr[m].st := M_FILLING;
    nw.valid := true;
    nw.r := r;
  elsif q != NRQ then
    r := rq[q].r;
    r.wbRes := false;
    undefine rq[q];
    rq[q].valid := false;
    rspRsv[r.src] := rspRsv[r.src] + 1;
    nw.valid := true;
    nw.r := r;
  else
    take := false;
    for t: Src do
      if !take & (offer = 3 | offer = t + 1) & CanAccept(t) & (offer != 3 | t = win | !CanAccept(win)) then
        take := true;
        s := t;
      endif;
    endfor;
    if take then
      undefine r;
      r.kind := KindAt(s, pc[s]);
      r.src := s;
      r.pc := pc[s];
      r.line := LineAt(s, pc[s]);
      r.age := nextAge;
      r.act := ACT_NONE;
      r.wbRes := false;
      nextAge := nextAge + 1;
      pc[s] := pc[s] + 1;
      if r.kind = K_ST | r.kind = K_AT then
        pay := pay + 1;
      endif;
      rspRsv[s] := rspRsv[s] + 1;
      nw.valid := true;
      nw.r := r;
    endif;
  endif;

  -- advance
  pipe[5] := pipe[4];
  if leave3 then
    undefine pipe[4];
    pipe[4].valid := false;
  else
    pipe[4] := pipe[3];
  endif;
  if leave2 then
    undefine pipe[3];
    pipe[3].valid := false;
  else
    pipe[3] := pipe[2];
  endif;
  pipe[2] := pipe[1];
  pipe[1] := nw;
  SortReplay();
end;

function PipeEmpty(): boolean;
begin
  for s: Stage do
    if pipe[s].valid then
      return false;
    endif;
  endfor;
  return true;
end;

function Done(): boolean;
begin
  if test = 0 | !PipeEmpty() | wb.valid | pay != 0 then
    return false;
  endif;
  for s: Src do
    if pc[s] != ProgLen(s) | rspCnt[s] != 0 | rspRsv[s] != 0 then
      return false;
    endif;
  endfor;
  for m: MshrId do
    if mshr[m].valid then
      return false;
    endif;
  endfor;
  for q: RqIdx do
    if rq[q].valid then
      return false;
    endif;
  endfor;
  return true;
end;

-- Every request performed, and every word holds its latest value in the cache or memory
function FinalOk(): boolean;
var
  w: 0..NWAY;
begin
  for s: Src do
    for p: PcId do
      if p < ProgLen(s) & !done[s][p] then
        return false;
      endif;
    endfor;
  endfor;
  for l: Line do
    w := FindWay(l);
    for k: Word do
      if w != NWAY & tags[w].wv[k] then
        if arr[w][k] != ref[l][k] then
          return false;
        endif;
      elsif mem[l][k] != ref[l][k] then
        return false;
      endif;
    endfor;
  endfor;
  return true;
end;

function TagsUnique(): boolean;
begin
  for a: Way do
    for b: Way do
      if a < b & tags[a].valid & tags[b].valid then
        if tags[a].line = tags[b].line then
          return false;
        endif;
      endif;
    endfor;
  endfor;
  if wb.valid then
    if wb.st = WB_WRITING & Present(wb.line) then
      return false;
    endif;
  endif;
  return true;
end;

-- Initial contents

procedure Fill(w: Way; l: Line);
begin
  tags[w].valid := true;
  tags[w].line := l;
  tags[w].wv[0] := true;
  tags[w].wv[1] := true;
  tags[w].dirty := false;
  arr[w] := mem[l];
end;

procedure InitTest(t: TestId);
begin
  test := t;
  for s: Src do
    pc[s] := 0;
    rspCnt[s] := 0;
    rspRsv[s] := 0;
    for p: PcId do
      done[s][p] := false;
    endfor;
  endfor;
  nextAge := 0;
  for s: Stage do
    pipe[s].valid := false;
  endfor;
  for l: Line do
    for k: Word do
      mem[l][k] := 0;
      ref[l][k] := 0;
    endfor;
  endfor;
  for w: Way do
    tags[w].valid := false;
  endfor;
  lru := 0;
  for m: MshrId do
    mshr[m].valid := false;
  endfor;
  wb.valid := false;
  for q: RqIdx do
    rq[q].valid := false;
  endfor;
  pay := 0;

  switch t
  case T_ORDER, T_HOT, T_WORDS:
    Fill(0, LA);
  case T_SIZES:
    -- a nonzero upper word, so that a lost upper half shows
    mem[LA][1] := 2;
    ref[LA][1] := 2;
    Fill(0, LA);
  case T_VICTIM:
    Fill(0, LA);
    Fill(1, LB);
  endswitch;
end;

procedure ResetAll();
begin
  undefine pc;
  undefine nextAge;
  undefine pipe;
  undefine tags;
  undefine arr;
  undefine lru;
  undefine mshr;
  undefine wb;
  undefine rq;
  undefine pay;
  undefine rspCnt;
  undefine rspRsv;
  undefine mem;
  undefine ref;
  undefine done;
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

ruleset offer: 0..3; win: Src do
  rule "clock"
    test != 0 & (offer = 3 | win = 0)
  ==>
  begin
    Cycle(offer, win);
  end;
end;

-- Memory and response side

ruleset m: MshrId do
  rule "memory returns fetch"
    test != 0 & mshr[m].valid & mshr[m].st = M_ISSUED
  ==>
  begin
    mshr[m].data := mem[mshr[m].line];
    mshr[m].st := M_READY;
  end;
end;

rule "memory acknowledges write-back"
  test != 0 & wb.valid & wb.st = WB_WRITING
==>
begin
  for k: Word do
    if wb.mask[k] then
      mem[wb.line][k] := wb.data[k];
    endif;
  endfor;
  undefine wb;
  wb.valid := false;
end;

ruleset s: Src do
  rule "source takes response"
    test != 0 & rspCnt[s] > 0
  ==>
  begin
    rspCnt[s] := rspCnt[s] - 1;
  end;
end;

rule "program finished"
  Done()
==>
begin
  ResetAll();
end;

invariant "one way per line, and no line both cached and in write-back"
  test = 0 | TagsUnique();

invariant "request lost or value lost at the end"
  !Done() | FinalOk();

liveness "program completes"
  PROGRESS = 0 | Done();

cover "atomic takes its operand from the atomic in P5"
  COVERS = 0 | (test != 0 & pipe[4].valid & pipe[4].r.kind = K_AT & pipe[4].r.act = ACT_HIT & pipe[4].r.fwd = FWD_NEXT);

cover "atomic takes a result held from P5"
  COVERS = 0 | (test != 0 & pipe[4].valid & pipe[4].r.kind = K_AT & pipe[4].r.act = ACT_HIT & pipe[4].r.fwd = FWD_HELD);

cover "dirty victim in the write-back buffer"
  COVERS = 0 | (test != 0 & wb.valid & wb.st = WB_WRITING);

cover "fill merges around valid words"
  COVERS = 0 | (test != 0 & exists s: Stage do
    pipe[s].valid & pipe[s].r.kind = K_FILL & s >= 4 & pipe[s].r.fill[0] != pipe[s].r.fill[1]
  endexists);

cover "allocation beside a way in use by an older request"
  COVERS = 0 | (test != 0 & pipe[3].valid
    & (pipe[3].r.act = ACT_ALLOC_ST | pipe[3].r.act = ACT_ALLOC_MISS)
    & exists s: Stage do
      s >= 4 & pipe[s].valid & pipe[s].r.way != pipe[3].r.way
    endexists);

cover "both MSHRs busy"
  COVERS = 0 | (test != 0 & forall m: MshrId do mshr[m].valid endforall);

cover "replay queue full"
  COVERS = 0 | (test != 0 & RqFree() = 0);

cover "payload buffer full"
  COVERS = 0 | (test != 0 & pay = NPAY);
