-- Host ordering model

const
  NUM_ID : 2;
  NUM_LINE : 2;
  NUM_BYTE : 2;
  NUM_OP : 3;
  NUM_SLOT : 2;
  NUM_TAG : 2;
  RET_DEPTH : 3;
  PERSIST_LINE : 0;
  FAULT_RMW_LINE : 0;
  PATTERN : NUM_OP + 1;
  -- Isolation requests queued behind the running one, four in the design.
  -- With two lines a depth of 0 refuses the other line's request while an
  -- isolation runs. A second run at a depth of 1 lets a read wait for a
  -- queued isolation of its own line instead.
  ISO_QUEUE_DEPTH : 0;

  -- Rules under test. Each is set false only to show its counterexample.
  FWD_COUNT_RULE : true;
  RMW_HOLD_RULE : true;
  ISO_WAIT_RULE : true;
  REFUSED_REREAD_RULE : true;
  -- Set false for the old rule, which reads every waiting read again at any
  -- isolation end. It passes too, because the model checks no bandwidth.
  TARGETED_REREAD_RULE : true;

type
  id_t : scalarset(NUM_ID);
  line_t : 0..NUM_LINE-1;
  byte_t : 0..NUM_BYTE-1;
  op_t : 1..NUM_OP;
  op_count_t : 0..NUM_OP;
  -- PATTERN stands for the isolation's test pattern
  version_t : 0..PATTERN;
  slot_t : scalarset(NUM_SLOT);
  tag_t : scalarset(NUM_TAG);
  chain_idx_t : 0..NUM_TAG-1;
  chain_count_t : 0..NUM_TAG;
  fwd_count_t : 0..NUM_TAG;
  ret_idx_t : 0..RET_DEPTH-1;
  ret_count_t : 0..RET_DEPTH;
  line_sel_t : 0..NUM_LINE;
  strb_sel_t : 0..NUM_BYTE;

  word_t : array[byte_t] of version_t;
  strb_t : array[byte_t] of boolean;
  line_set_t : array[line_t] of boolean;

  kind_e : enum { K_READ, K_WRITE, K_FENCE };
  op_state_e : enum { OP_IDLE, OP_OPEN, OP_DONE };
  tag_state_e : enum { T_FREE, T_DRAM, T_DRAM_OUT, T_ISO_WAIT, T_FWD, T_DATA };
  slot_state_e : enum { S_FREE, S_OPEN, S_ISSUED, S_SENT };
  rmw_e : enum { RMW_NONE, RMW_NEED, RMW_OUT, RMW_ISO_WAIT };
  src_e : enum { SRC_HOST, SRC_RMW, SRC_ISO };
  iso_state_e : enum { ISO_IDLE, ISO_BLOCK, ISO_READ_OUT, ISO_RESTORE };
  adr_e : enum { ADR_IDLE, ADR_DRAIN, ADR_DONE };

  op_r : record
    state : op_state_e;
    kind : kind_e;
    id : id_t;
    line : line_t;
    lines : line_set_t;
    strb : strb_t;
    queued : line_set_t;
    floor : word_t;
  end;

  tag_r : record
    state : tag_state_e;
    op : op_t;
    line : line_t;
    slot : slot_t;
    data : word_t;
    data_line : line_t;
    refused : boolean;
  end;

  slot_r : record
    state : slot_state_e;
    line : line_t;
    strb : strb_t;
    filled : boolean;
    data : word_t;
    rmw : rmw_e;
    fwd : fwd_count_t;
    refused : boolean;
  end;

  newest_r : record
    valid : boolean;
    slot : slot_t;
  end;

  chain_r : record
    tags : array[chain_idx_t] of tag_t;
    count : chain_count_t;
  end;

  iso_r : record
    state : iso_state_e;
    line : line_t;
    saved : word_t;
  end;

  ret_r : record
    src : src_e;
    tag : tag_t;
    slot : slot_t;
    line : line_t;
    data : word_t;
  end;

var
  -- host and front end
  ops : array[op_t] of op_r;
  op_count : op_count_t;
  aw_next : op_count_t;
  b_next : op_count_t;
  chain : array[id_t] of chain_r;

  -- read queue and write queue
  tags : array[tag_t] of tag_r;
  slots : array[slot_t] of slot_r;
  newest : array[line_t] of newest_r;

  -- DRAM and its in-order read return
  dram : array[line_t] of word_t;
  ret : array[ret_idx_t] of ret_r;
  ret_count : ret_count_t;

  -- isolation and its request queue
  iso : iso_r;
  iso_queued : line_set_t;

  -- ADR
  adr : adr_e;
  adr_used : boolean;

  -- reference state
  acked : array[line_t] of word_t;
  queued_version : array[line_t] of word_t;
  landed : array[line_t] of word_t;

-- Helpers

function is_write(o : op_t) : boolean;
begin
  return ops[o].state != OP_IDLE & ops[o].kind != K_READ;
end;

function all_queued(o : op_t) : boolean;
begin
  if ops[o].kind = K_FENCE then
    return true;
  endif;
  for l : line_t do
    if ops[o].lines[l] & !ops[o].queued[l] then
      return false;
    endif;
  end;
  return true;
end;

function is_persistent(o : op_t) : boolean;
begin
  return ops[o].kind = K_WRITE & ops[o].lines[PERSIST_LINE];
end;

-- Oldest write with lines still to queue, and oldest write or fence
-- without its B
procedure find_aw_next();
begin
  aw_next := 0;
  for o : op_t do
    if aw_next = 0 & ops[o].state = OP_OPEN then
      if ops[o].kind = K_WRITE & !all_queued(o) then
        aw_next := o;
      endif;
    endif;
  end;
end;

procedure find_b_next();
begin
  b_next := 0;
  for o : op_t do
    if b_next = 0 & ops[o].state = OP_OPEN then
      if ops[o].kind != K_READ then
        b_next := o;
      endif;
    endif;
  end;
end;

function strb_full(s : strb_t) : boolean;
begin
  for b : byte_t do
    if !s[b] then
      return false;
    endif;
  end;
  return true;
end;

function slot_complete(s : slot_t) : boolean;
begin
  return slots[s].state != S_FREE & (strb_full(slots[s].strb) | slots[s].filled);
end;

-- Lines under an isolation take no RD or WR of the host or the write queue
function blocked(l : line_t) : boolean;
begin
  return iso.state != ISO_IDLE & iso.line = l;
end;

-- A RD of a line is placed after the data of every earlier WR of that line
function wr_data_pending(l : line_t) : boolean;
begin
  return exists s : slot_t do slots[s].state = S_ISSUED & slots[s].line = l end;
end;

function queued_count() : 0..NUM_LINE;
var count : 0..NUM_LINE;
begin
  count := 0;
  for l : line_t do
    if iso_queued[l] then
      count := count + 1;
    endif;
  end;
  return count;
end;

-- A request starts the isolation, merges with the running or a queued one
-- of its line, is queued, or is refused when the queue is full
procedure request_iso(l : line_t; var refused : boolean);
begin
  refused := false;
  if iso.state = ISO_IDLE then
    iso.state := ISO_BLOCK;
    iso.line := l;
  elsif iso.line != l & !iso_queued[l] then
    if queued_count() < ISO_QUEUE_DEPTH then
      iso_queued[l] := true;
    else
      refused := true;
    endif;
  endif;
end;

procedure free_iso();
begin
  iso.state := ISO_IDLE;
  undefine iso.line;
  undefine iso.saved;
end;

procedure free_tag(t : tag_t);
begin
  tags[t].state := T_FREE;
  undefine tags[t].op;
  undefine tags[t].line;
  undefine tags[t].slot;
  undefine tags[t].data;
  undefine tags[t].data_line;
  undefine tags[t].refused;
end;

procedure free_slot(s : slot_t);
begin
  slots[s].state := S_FREE;
  undefine slots[s].line;
  undefine slots[s].strb;
  undefine slots[s].filled;
  undefine slots[s].data;
  undefine slots[s].rmw;
  undefine slots[s].fwd;
  undefine slots[s].refused;
end;

procedure push_ret(src : src_e; l : line_t);
begin
  assert ret_count < RET_DEPTH "read return FIFO overflow";
  ret[ret_count].src := src;
  ret[ret_count].line := l;
  ret[ret_count].data := dram[l];
  ret_count := ret_count + 1;
end;

procedure pop_ret();
begin
  for i : ret_idx_t do
    if i < RET_DEPTH - 1 then
      ret[i] := ret[i + 1];
    endif;
  end;
  undefine ret[RET_DEPTH - 1];
  ret_count := ret_count - 1;
end;

-- Write one line of the head write into the write queue
procedure record_line(o : op_t; l : line_t);
begin
  ops[o].queued[l] := true;
  for b : byte_t do
    if ops[o].strb[b] then
      queued_version[l][b] := o;
    endif;
  end;
  find_aw_next();
end;

-- Start state

startstate
begin
  for o : op_t do
    ops[o].state := OP_IDLE;
  end;
  op_count := 0;
  aw_next := 0;
  b_next := 0;
  for i : id_t do
    chain[i].count := 0;
  end;
  for t : tag_t do
    free_tag(t);
  end;
  for s : slot_t do
    free_slot(s);
  end;
  for l : line_t do
    newest[l].valid := false;
    for b : byte_t do
      dram[l][b] := 0;
      acked[l][b] := 0;
      queued_version[l][b] := 0;
    end;
  end;
  ret_count := 0;
  free_iso();
  for l : line_t do
    iso_queued[l] := false;
  end;
  for l : line_t do
    for b : byte_t do
      landed[l][b] := 0;
    end;
  end;
  adr := ADR_IDLE;
  adr_used := false;
end;

-- Host requests

-- Line choice 0 and 1 name one line, 2 names both. Strobe choice 0 is a
-- full line, 1 and 2 write byte 0 or byte 1. A write of both lines is
-- full, which keeps the run under five minutes.
ruleset i : id_t; line_sel : line_sel_t; strb_sel : strb_sel_t do
  rule "host AW write"
    op_count < NUM_OP & adr = ADR_IDLE & (line_sel < NUM_LINE | strb_sel = 0)
  ==>
  var o : op_t;
  begin
    o := op_count + 1;
    op_count := o;
    ops[o].state := OP_OPEN;
    ops[o].kind := K_WRITE;
    ops[o].id := i;
    for l : line_t do
      ops[o].lines[l] := line_sel = NUM_LINE | line_sel = l;
      ops[o].queued[l] := false;
    end;
    for b : byte_t do
      ops[o].strb[b] := strb_sel = 0 | strb_sel = b + 1;
    end;
    find_aw_next();
    find_b_next();
  endrule;
endruleset;

ruleset i : id_t do
  rule "host AW fence"
    op_count < NUM_OP & adr = ADR_IDLE
  ==>
  var o : op_t;
  begin
    o := op_count + 1;
    op_count := o;
    ops[o].state := OP_OPEN;
    ops[o].kind := K_FENCE;
    ops[o].id := i;
    find_b_next();
  endrule;
endruleset;

-- The read is inserted and looked up in the write queue in the same step.
ruleset i : id_t; l : line_t; t : tag_t do
  rule "host AR"
    op_count < NUM_OP & adr = ADR_IDLE & tags[t].state = T_FREE
  ==>
  var o : op_t;
  begin
    o := op_count + 1;
    op_count := o;
    ops[o].state := OP_OPEN;
    ops[o].kind := K_READ;
    ops[o].id := i;
    ops[o].line := l;
    ops[o].floor := acked[l];

    tags[t].op := o;
    tags[t].line := l;
    if newest[l].valid then
      tags[t].state := T_FWD;
      tags[t].slot := newest[l].slot;
      if FWD_COUNT_RULE then
        slots[newest[l].slot].fwd := slots[newest[l].slot].fwd + 1;
      endif;
    else
      tags[t].state := T_DRAM;
    endif;

    chain[i].tags[chain[i].count] := t;
    chain[i].count := chain[i].count + 1;
  endrule;
endruleset;

-- Front end: lines into the write queue in AW order

ruleset l : line_t do
  rule "queue line, merge"
    aw_next != 0 & ops[aw_next].lines[l] & !ops[aw_next].queued[l] &
    (l = 0 | !ops[aw_next].lines[0] | ops[aw_next].queued[0]) &
    newest[l].valid & slots[newest[l].slot].state = S_OPEN
  ==>
  var o : op_t;
  begin
    o := aw_next;
    alias e : slots[newest[l].slot] do
      for b : byte_t do
        if ops[o].strb[b] then
          e.data[b] := o;
          e.strb[b] := true;
        endif;
      end;
      if strb_full(e.strb) & (e.rmw = RMW_NEED | e.rmw = RMW_ISO_WAIT) then
        e.rmw := RMW_NONE;
        undefine e.refused;
      endif;
    endalias;
    record_line(o, l);
  endrule;
endruleset;

ruleset l : line_t; s : slot_t do
  rule "queue line, new entry"
    aw_next != 0 & ops[aw_next].lines[l] & !ops[aw_next].queued[l] &
    (l = 0 | !ops[aw_next].lines[0] | ops[aw_next].queued[0]) &
    !(newest[l].valid & slots[newest[l].slot].state = S_OPEN) &
    slots[s].state = S_FREE
  ==>
  var o : op_t;
  begin
    o := aw_next;
    alias e : slots[s] do
      e.state := S_OPEN;
      e.line := l;
      e.filled := false;
      e.fwd := 0;
      for b : byte_t do
        e.strb[b] := ops[o].strb[b];
        if ops[o].strb[b] then
          e.data[b] := o;
        endif;
      end;
      if strb_full(e.strb) then
        e.rmw := RMW_NONE;
      else
        e.rmw := RMW_NEED;
      endif;
    endalias;
    newest[l].valid := true;
    newest[l].slot := s;
    record_line(o, l);
  endrule;
endruleset;

-- Front end: B in AW order, once every line is queued

rule "send B"
  b_next != 0 & all_queued(b_next)
==>
var o : op_t;
begin
  o := b_next;
  for p : op_t do
    if p < o & is_write(p) then
      assert ops[p].id != ops[o].id | ops[p].state = OP_DONE
        "B out of AW order for one ID";
      if ops[o].kind = K_FENCE & is_persistent(p) then
        assert all_queued(p) "fence completed before an earlier persistent write was queued";
      endif;
    endif;
  end;

  if ops[o].kind = K_WRITE then
    for l : line_t do
      if ops[o].lines[l] then
        for b : byte_t do
          if ops[o].strb[b] then
            acked[l][b] := o;
          endif;
        end;
      endif;
    end;
  endif;
  ops[o].state := OP_DONE;
  find_b_next();
end;

-- Front end: R in AR order per ID

ruleset i : id_t do
  rule "send R"
    chain[i].count > 0 & tags[chain[i].tags[0]].state = T_DATA
  ==>
  var t : tag_t;
      o : op_t;
  begin
    t := chain[i].tags[0];
    o := tags[t].op;
    for p : op_t do
      if p < o & ops[p].state = OP_OPEN then
        assert ops[p].kind != K_READ | ops[p].id != i "R out of AR order for one ID";
      endif;
    end;
    assert tags[t].data_line = ops[o].line "read returned the data of another line";
    for b : byte_t do
      assert tags[t].data[b] != PATTERN "read returned the isolation's test pattern";
      assert tags[t].data[b] >= ops[o].floor[b]
        "read accepted after a B returned data older than that write";
    end;

    ops[o].state := OP_DONE;
    free_tag(t);
    for k : chain_idx_t do
      if k + 1 < chain[i].count then
        chain[i].tags[k] := chain[i].tags[k + 1];
      endif;
    end;
    undefine chain[i].tags[chain[i].count - 1];
    chain[i].count := chain[i].count - 1;
  endrule;
endruleset;

-- Scheduler and DRAM

-- Host reads are held while ADR drains.
ruleset t : tag_t do
  rule "issue host RD"
    tags[t].state = T_DRAM & adr = ADR_IDLE & ret_count < RET_DEPTH &
    !blocked(tags[t].line) & !wr_data_pending(tags[t].line)
  ==>
  begin
    tags[t].state := T_DRAM_OUT;
    ret[ret_count].tag := t;
    push_ret(SRC_HOST, tags[t].line);
  endrule;
endruleset;

ruleset s : slot_t do
  rule "issue RMW RD"
    slots[s].state = S_OPEN & slots[s].rmw = RMW_NEED & ret_count < RET_DEPTH &
    !blocked(slots[s].line) & !wr_data_pending(slots[s].line)
  ==>
  begin
    slots[s].rmw := RMW_OUT;
    ret[ret_count].slot := s;
    push_ret(SRC_RMW, slots[s].line);
  endrule;
endruleset;

-- The WR takes the entry's data, which DRAM holds once the data is sent.
-- The data read-out is folded into the WR because no merge follows it.
ruleset s : slot_t do
  rule "issue WR"
    slots[s].state = S_OPEN & slot_complete(s) &
    !blocked(slots[s].line) & !wr_data_pending(slots[s].line)
  ==>
  begin
    slots[s].state := S_ISSUED;
  endrule;
endruleset;

ruleset s : slot_t do
  rule "send WR data"
    slots[s].state = S_ISSUED
  ==>
  begin
    dram[slots[s].line] := slots[s].data;
    landed[slots[s].line] := slots[s].data;
    slots[s].state := S_SENT;
  endrule;
endruleset;

ruleset s : slot_t do
  rule "free entry"
    slots[s].state = S_SENT &
    (!FWD_COUNT_RULE | slots[s].fwd = 0) &
    (!RMW_HOLD_RULE | slots[s].rmw != RMW_OUT)
  ==>
  begin
    for l : line_t do
      if newest[l].valid & newest[l].slot = s then
        newest[l].valid := false;
        undefine newest[l].slot;
      endif;
    end;
    free_slot(s);
  endrule;
endruleset;

-- A waiting read wakes when the isolation of its own line ends, or at any
-- end once its request was refused
function wakes(l : line_t; refused : boolean) : boolean;
begin
  return !TARGETED_REREAD_RULE | l = iso.line | (REFUSED_REREAD_RULE & refused);
end;

procedure end_iso();
var started : boolean;
begin
  for t : tag_t do
    if tags[t].state = T_ISO_WAIT then
      if wakes(tags[t].line, tags[t].refused) then
        tags[t].state := T_DRAM;
        undefine tags[t].refused;
      endif;
    endif;
  end;
  for s : slot_t do
    if slots[s].state != S_FREE then
      if slots[s].rmw = RMW_ISO_WAIT then
        if wakes(slots[s].line, slots[s].refused) then
          slots[s].rmw := RMW_NEED;
          undefine slots[s].refused;
        endif;
      endif;
    endif;
  end;
  free_iso();

  -- Start the next queued request
  started := false;
  for l : line_t do
    if !started & iso_queued[l] then
      iso_queued[l] := false;
      iso.state := ISO_BLOCK;
      iso.line := l;
      started := true;
    endif;
  end;
end;

-- Only RMW reads of FAULT_RMW_LINE fault, which keeps the run under five minutes
function fault_allowed() : boolean;
begin
  if ret[0].src = SRC_HOST then
    return true;
  elsif ret[0].src = SRC_RMW then
    return ret[0].line = FAULT_RMW_LINE & slots[ret[0].slot].state = S_OPEN & !strb_full(slots[ret[0].slot].strb);
  else
    return false;
  endif;
end;

-- A returned host line, or an RMW line of FAULT_RMW_LINE, may be not clean,
-- and its read then waits for an isolation of the line. A discarded RMW line is never faulted. The
-- isolation read takes either verdict. Faults are not counted, so a read can
-- fail again after every isolation.
ruleset bad : boolean do
  rule "read return"
    ret_count > 0 &
    (!bad | ret[0].src = SRC_ISO | fault_allowed())
  ==>
  begin
    alias r : ret[0] do
      if r.src = SRC_HOST then
        if tags[r.tag].state != T_DRAM_OUT then
          error "read data for a tag that has no read outstanding";
        endif;
        if bad then
          tags[r.tag].state := T_ISO_WAIT;
          request_iso(r.line, tags[r.tag].refused);
        else
          tags[r.tag].state := T_DATA;
          tags[r.tag].data := r.data;
          tags[r.tag].data_line := r.line;
        endif;
      elsif r.src = SRC_RMW then
        alias e : slots[r.slot] do
          if e.state = S_FREE then
            error "RMW data for a free slot";
          endif;
          if e.rmw != RMW_OUT then
            error "RMW data for a slot with no RMW read outstanding";
          endif;
          assert e.line = r.line "RMW data landed in a slot reused by another line";
          if e.state = S_OPEN & !strb_full(e.strb) then
            if bad then
              e.rmw := RMW_ISO_WAIT;
              request_iso(r.line, e.refused);
            else
              for b : byte_t do
                if !e.strb[b] then
                  e.data[b] := r.data[b];
                endif;
              end;
              e.filled := true;
              e.rmw := RMW_NONE;
            endif;
          else
            e.rmw := RMW_NONE;
          endif;
        endalias;
      else
        if iso.state != ISO_READ_OUT then
          error "isolation data with no isolation read outstanding";
        endif;
        assert iso.line = r.line "isolation data of another line";

        -- Run the pattern test, which leaves the pattern in the line
        -- until the write-back
        if bad then
          iso.saved := r.data;
          for b : byte_t do
            dram[iso.line][b] := PATTERN;
          end;
          iso.state := ISO_RESTORE;
        else
          end_iso();
        endif;
      endif;
    endalias;
    pop_ret();
  endrule;
endruleset;

-- Forward from a complete entry; a read on a partial entry waits here.
ruleset t : tag_t do
  rule "forward"
    tags[t].state = T_FWD & slot_complete(tags[t].slot)
  ==>
  begin
    alias e : slots[tags[t].slot] do
      assert e.line = tags[t].line "forward returned the data of another line";
      tags[t].state := T_DATA;
      tags[t].data := e.data;
      tags[t].data_line := e.line;
      if FWD_COUNT_RULE then
        e.fwd := e.fwd - 1;
      endif;
    endalias;
    undefine tags[t].slot;
  endrule;
endruleset;

-- Isolation

-- The isolation read gets no write-to-read spacing of its own, so only the
-- wait for the writes issued before the block orders it after their data.
rule "isolation read"
  iso.state = ISO_BLOCK & ret_count < RET_DEPTH &
  (!ISO_WAIT_RULE | !wr_data_pending(iso.line))
==>
begin
  iso.state := ISO_READ_OUT;
  push_ret(SRC_ISO, iso.line);
end;

rule "isolation write-back"
  iso.state = ISO_RESTORE
==>
begin
  for b : byte_t do
    assert iso.saved[b] >= landed[iso.line][b] "an isolation wrote older data over a newer write";
  end;
  dram[iso.line] := iso.saved;
  end_iso();
end;

-- ADR drain

rule "ADR rises"
  adr = ADR_IDLE & !adr_used
==>
begin
  adr := ADR_DRAIN;
  adr_used := true;
end;

rule "ADR done"
  adr = ADR_DRAIN & aw_next = 0 & iso.state = ISO_IDLE &
  forall s : slot_t do slots[s].state = S_FREE end
==>
begin
  for l : line_t do
    for b : byte_t do
      assert dram[l][b] = queued_version[l][b] "a queued write is missing from DRAM after ADR";
      assert dram[l][b] >= acked[l][b]
        "an acknowledged write is missing from DRAM after ADR";
    end;
  end;
  adr := ADR_DONE;
end;

rule "ADR falls"
  adr = ADR_DONE
==>
begin
  adr := ADR_IDLE;
end;

-- Properties

-- Every waiting read can be read again, which the deadlock check alone
-- misses while other requests keep the model busy
liveness "no read waits forever for an isolation"
  forall t : tag_t do tags[t].state != T_ISO_WAIT end &
  forall s : slot_t do slots[s].state = S_FREE | slots[s].rmw != RMW_ISO_WAIT end;

invariant "one unissued entry per line"
  forall s1 : slot_t do forall s2 : slot_t do
    (s1 != s2 & slots[s1].state = S_OPEN & slots[s2].state = S_OPEN) ->
      slots[s1].line != slots[s2].line
  end end;

-- A state with no enabled rule is reported as a deadlock, so the finished
-- state must keep one rule enabled.
rule "finished"
  op_count = NUM_OP & adr = ADR_IDLE &
  forall o : op_t do ops[o].state = OP_DONE end &
  forall s : slot_t do slots[s].state = S_FREE end &
  ret_count = 0 & iso.state = ISO_IDLE
==>
begin
end;
