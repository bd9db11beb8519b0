-- Write-queue merge pipeline model

const
  NUM_SLOT : 2;
  NUM_LINE : 2;
  NUM_BYTE : 2;
  NUM_WRITE : 3;
  RMW_DEPTH : 2;
  NUM_STRB : 3;

  -- Rules under test. Each is set false only to show its counterexample.
  BYPASS_RULE : true;
  FWD_COUNT_RULE : true;
  RMW_HOLD_RULE : true;

type
  slot_t : 0..NUM_SLOT-1;
  slot_sel_t : 0..NUM_SLOT;
  line_t : 0..NUM_LINE-1;
  line_sel_t : 0..NUM_LINE;
  byte_t : 0..NUM_BYTE-1;
  -- 0 is a word never written, 1 .. NUM_LINE the old contents of a line,
  -- and every later value one host write
  value_t : 0..NUM_LINE+NUM_WRITE;
  write_count_t : 0..NUM_WRITE;
  write_sel_t : 0..NUM_LINE*NUM_STRB;
  rmw_idx_t : 0..RMW_DEPTH-1;
  rmw_count_t : 0..RMW_DEPTH;
  fwd_count_t : 0..1;

  word_t : array[byte_t] of value_t;
  strb_t : array[byte_t] of boolean;

  slot_state_e : enum { S_FREE, S_OPEN, S_ISSUED, S_LEFT };
  rmw_e : enum { RMW_NONE, RMW_NEED, RMW_OUT };
  read_state_e : enum { RD_IDLE, RD_WAIT, RD_DONE };

  slot_r : record
    state : slot_state_e;
    line : line_t;
    strb : strb_t;
    filled : boolean;
    rmw : rmw_e;
    fwd : fwd_count_t;
    expect : word_t;
  end;

  -- One merge: bytes set in mask take data, the others keep the word
  stage_r : record
    valid : boolean;
    slot : slot_t;
    mask : strb_t;
    data : word_t;
    word : word_t;
  end;

  rmw_r : record
    slot : slot_t;
    line : line_t;
    data : word_t;
  end;

  fill_r : record
    valid : boolean;
    slot : slot_t;
    mask : strb_t;
    data : word_t;
  end;

  newest_r : record
    valid : boolean;
    slot : slot_t;
  end;

  read_r : record
    state : read_state_e;
    line : line_t;
    slot : slot_t;
    floor : word_t;
  end;

  readout_r : record
    valid : boolean;
    slot : slot_t;
  end;

var
  -- write queue control
  slots : array[slot_t] of slot_r;
  newest : array[line_t] of newest_r;

  -- write-data RAM and merge pipeline (merge, write, done)
  ram : array[slot_t] of word_t;
  merge_stage : stage_r;
  write_stage : stage_r;
  done_stage : stage_r;
  fill_buffer : fill_r;
  readout : readout_r;

  -- DRAM and outstanding RMW reads, in order
  dram : array[line_t] of word_t;
  rmw_queue : array[rmw_idx_t] of rmw_r;
  rmw_count : rmw_count_t;
  rmw_return_last : boolean;

  -- host
  write_count : write_count_t;
  host_read : read_r;

  -- reference state
  truth : array[line_t] of word_t;
  value_line : array[value_t] of line_t;

-- Helpers

function strb_full(s : strb_t) : boolean;
begin
  for b : byte_t do
    if !s[b] then
      return false;
    endif;
  end;
  return true;
end;

function complete(s : slot_t) : boolean;
begin
  return slots[s].state != S_FREE & (strb_full(slots[s].strb) | slots[s].filled);
end;

-- A slot has settled once no merge for it waits in the fill buffer or sits
-- in the merge or write stage.
function settled(s : slot_t) : boolean;
begin
  return !(fill_buffer.valid & fill_buffer.slot = s) &
         !(merge_stage.valid & merge_stage.slot = s) &
         !(write_stage.valid & write_stage.slot = s);
end;

function forward_ok(s : slot_t) : boolean;
begin
  return complete(s) & settled(s);
end;

function take_ok(sel : slot_sel_t) : boolean;
begin
  if sel = 0 then
    return true;
  endif;
  return slots[sel - 1].state = S_OPEN & complete(sel - 1) & settled(sel - 1) &
         !readout.valid;
end;

function rmw_issue_ok(sel : slot_sel_t) : boolean;
begin
  if sel = 0 then
    return true;
  endif;
  return slots[sel - 1].state = S_OPEN & slots[sel - 1].rmw = RMW_NEED &
         rmw_count < RMW_DEPTH;
end;

-- The returning RMW data is merged, not discarded
function fill_merges() : boolean;
begin
  alias h : rmw_queue[0] do
    return slots[h.slot].state = S_OPEN & slots[h.slot].rmw = RMW_OUT &
           !strb_full(slots[h.slot].strb);
  endalias;
end;

-- A returning fill goes into the pipeline ahead of a host write.
function pipe_busy(ret_sel : boolean) : boolean;
begin
  return readout.valid | fill_buffer.valid | (ret_sel & fill_merges());
end;

-- Slot that a host write of line l merges into, or NUM_SLOT for a new entry
function merge_slot(l : line_t; take_sel : slot_sel_t) : slot_sel_t;
begin
  if newest[l].valid then
    if slots[newest[l].slot].state = S_OPEN & take_sel != newest[l].slot + 1 then
      return newest[l].slot;
    endif;
  endif;
  return NUM_SLOT;
end;

function free_slot_count() : slot_sel_t;
var n : slot_sel_t;
begin
  n := 0;
  for s : slot_t do
    if slots[s].state = S_FREE then
      n := n + 1;
    endif;
  end;
  return n;
end;

function write_ok(sel : write_sel_t; take_sel : slot_sel_t; ret_sel : boolean) : boolean;
var l : line_t;
begin
  if sel = 0 then
    return true;
  endif;
  l := (sel - 1) / NUM_STRB;
  return write_count < NUM_WRITE & !pipe_busy(ret_sel) &
         (merge_slot(l, take_sel) != NUM_SLOT | free_slot_count() > 0);
end;

procedure clear_stage(var st : stage_r);
begin
  st.valid := false;
  undefine st.slot;
  undefine st.mask;
  undefine st.data;
  undefine st.word;
end;

procedure free_slot(s : slot_t);
begin
  slots[s].state := S_FREE;
  undefine slots[s].line;
  undefine slots[s].strb;
  undefine slots[s].filled;
  undefine slots[s].rmw;
  undefine slots[s].fwd;
  undefine slots[s].expect;
end;

-- Start state

startstate
begin
  for s : slot_t do
    free_slot(s);
    for b : byte_t do
      ram[s][b] := 0;
    end;
  end;
  for l : line_t do
    newest[l].valid := false;
    undefine newest[l].slot;
    for b : byte_t do
      dram[l][b] := l + 1;
      truth[l][b] := l + 1;
    end;
  end;
  for v : value_t do
    undefine value_line[v];
  end;
  for l : line_t do
    value_line[l + 1] := l;
  end;
  clear_stage(merge_stage);
  clear_stage(write_stage);
  clear_stage(done_stage);
  fill_buffer.valid := false;
  undefine fill_buffer.slot;
  undefine fill_buffer.mask;
  undefine fill_buffer.data;
  readout.valid := false;
  undefine readout.slot;
  rmw_count := 0;
  for i : rmw_idx_t do
    undefine rmw_queue[i];
  end;
  rmw_return_last := false;
  write_count := 0;
  host_read.state := RD_IDLE;
  undefine host_read.line;
  undefine host_read.slot;
  undefine host_read.floor;
end;

-- One clock cycle. The inputs are: a WR take, an RMW read issue, an RMW
-- return, a host line write and a host read, each of which may be absent.
-- A WR takes two cycles of data bus and a returned line two cycles, so
-- neither happens in two consecutive cycles.
ruleset take_sel : slot_sel_t; rmw_sel : slot_sel_t; ret_sel : boolean;
        write_sel : write_sel_t; read_sel : line_sel_t do
  rule "cycle"
    take_ok(take_sel) & rmw_issue_ok(rmw_sel) &
    (!ret_sel | (rmw_count > 0 & !rmw_return_last)) &
    write_ok(write_sel, take_sel, ret_sel) &
    (read_sel = 0 | host_read.state = RD_IDLE)
  ==>
  var port_used : boolean;
      word : word_t;
      base : word_t;
      merged : word_t;
      enter : stage_r;
      fill_now : fill_r;
      s : slot_t;
      l : line_t;
      version : value_t;
  begin
    port_used := false;
    clear_stage(enter);
    fill_now.valid := false;

    -- WR read-out, first on the RAM read port
    if readout.valid then
      s := readout.slot;
      word := ram[s];
      for b : byte_t do
        assert word[b] = slots[s].expect[b] "WR data differs from the acknowledged data";
      end;
      slots[s].state := S_LEFT;
      readout.valid := false;
      undefine readout.slot;
      port_used := true;
    endif;

    -- RMW return, merged or discarded
    if ret_sel then
      alias h : rmw_queue[0] do
        s := h.slot;
        if slots[s].state = S_FREE then
          error "RMW data for a free slot";
        endif;
        if slots[s].rmw != RMW_OUT then
          error "RMW data for a slot with no RMW read outstanding";
        endif;
        assert slots[s].line = h.line "RMW data landed in a slot reused by another line";
        if slots[s].state = S_OPEN & !strb_full(slots[s].strb) then
          fill_now.valid := true;
          fill_now.slot := s;
          for b : byte_t do
            fill_now.mask[b] := !slots[s].strb[b];
            if !slots[s].strb[b] then
              slots[s].expect[b] := h.data[b];
            endif;
          end;
          fill_now.data := h.data;
          slots[s].filled := true;
        endif;
        slots[s].rmw := RMW_NONE;
      endalias;
      for i : rmw_idx_t do
        if i + 1 < rmw_count then
          rmw_queue[i] := rmw_queue[i + 1];
        endif;
      end;
      undefine rmw_queue[rmw_count - 1];
      rmw_count := rmw_count - 1;
    endif;
    rmw_return_last := ret_sel;

    -- Pipeline entry: a buffered fill, then a new fill, then a host write
    if fill_buffer.valid & !port_used then
      enter.valid := true;
      enter.slot := fill_buffer.slot;
      enter.mask := fill_buffer.mask;
      enter.data := fill_buffer.data;
      fill_buffer.valid := false;
      undefine fill_buffer.slot;
      undefine fill_buffer.mask;
      undefine fill_buffer.data;
      port_used := true;
    endif;
    if fill_now.valid then
      if port_used then
        assert !fill_buffer.valid "fill buffer overflow";
        fill_buffer := fill_now;
      else
        enter.valid := true;
        enter.slot := fill_now.slot;
        enter.mask := fill_now.mask;
        enter.data := fill_now.data;
        port_used := true;
      endif;
    endif;

    -- WR take; the entry stops merging in this cycle
    if take_sel != 0 then
      s := take_sel - 1;
      for b : byte_t do
        assert slots[s].expect[b] = truth[slots[s].line][b]
          "WR entry misses an acknowledged write";
      end;
      slots[s].state := S_ISSUED;
      dram[slots[s].line] := slots[s].expect;
      readout.valid := true;
      readout.slot := s;
    endif;

    -- Host read lookup before this cycle's write; a read that finds no entry
    -- goes to DRAM
    if read_sel != 0 then
      l := read_sel - 1;
      if newest[l].valid then
        host_read.state := RD_WAIT;
        host_read.line := l;
        host_read.slot := newest[l].slot;
        host_read.floor := truth[l];
        if FWD_COUNT_RULE then
          slots[newest[l].slot].fwd := slots[newest[l].slot].fwd + 1;
        endif;
      else
        host_read.state := RD_DONE;
      endif;
    endif;

    -- Host line write; the transfer is the point at which it counts as acknowledged
    if write_sel != 0 then
      assert !port_used "host write accepted while the pipeline entry is taken";
      l := (write_sel - 1) / NUM_STRB;
      write_count := write_count + 1;
      version := NUM_LINE + write_count;
      value_line[version] := l;
      if merge_slot(l, take_sel) != NUM_SLOT then
        s := merge_slot(l, take_sel);
      else
        for f : slot_t do
          if slots[NUM_SLOT - 1 - f].state = S_FREE then
            s := NUM_SLOT - 1 - f;
          endif;
        end;
        slots[s].state := S_OPEN;
        slots[s].line := l;
        slots[s].filled := false;
        slots[s].fwd := 0;
        slots[s].rmw := RMW_NEED;
        for b : byte_t do
          slots[s].strb[b] := false;
          slots[s].expect[b] := 0;
        end;
        newest[l].valid := true;
        newest[l].slot := s;
      endif;
      enter.valid := true;
      enter.slot := s;
      for b : byte_t do
        enter.mask[b] := (write_sel - 1) % NUM_STRB = 0 | (write_sel - 1) % NUM_STRB = b + 1;
        enter.data[b] := 0;
        if enter.mask[b] then
          enter.data[b] := version;
          slots[s].strb[b] := true;
          slots[s].expect[b] := version;
          truth[l][b] := version;
        endif;
      end;
      if strb_full(slots[s].strb) & slots[s].rmw = RMW_NEED then
        slots[s].rmw := RMW_NONE;
      endif;
      port_used := true;
    endif;

    -- Forward, last on the RAM read port
    if host_read.state = RD_WAIT & !port_used then
      if forward_ok(host_read.slot) then
        s := host_read.slot;
        word := ram[s];
        for b : byte_t do
          assert word[b] != 0 "forward returned a word never written";
          assert value_line[word[b]] = host_read.line
            "forward returned the data of another line";
          assert word[b] >= host_read.floor[b] "forward returned stale data";
        end;
        if FWD_COUNT_RULE then
          slots[s].fwd := slots[s].fwd - 1;
        endif;
        host_read.state := RD_DONE;
        undefine host_read.slot;
      endif;
    endif;

    -- RMW read issue; DRAM returns lines in command order
    if rmw_sel != 0 then
      s := rmw_sel - 1;
      slots[s].rmw := RMW_OUT;
      rmw_queue[rmw_count].slot := s;
      rmw_queue[rmw_count].line := slots[s].line;
      rmw_queue[rmw_count].data := dram[slots[s].line];
      rmw_count := rmw_count + 1;
    endif;

    -- Merge stage, with the same-slot bypass from the write and done stages
    if merge_stage.valid then
      base := merge_stage.word;
      if BYPASS_RULE then
        if write_stage.valid & write_stage.slot = merge_stage.slot then
          base := write_stage.word;
        elsif done_stage.valid & done_stage.slot = merge_stage.slot then
          base := done_stage.word;
        endif;
      endif;
      for b : byte_t do
        if merge_stage.mask[b] then
          merged[b] := merge_stage.data[b];
        else
          merged[b] := base[b];
        endif;
      end;
    endif;

    -- RAM read for the entering merge; a same-cycle write is not seen
    if enter.valid then
      enter.word := ram[enter.slot];
    endif;

    -- RAM write from the write stage
    if write_stage.valid then
      ram[write_stage.slot] := write_stage.word;
    endif;

    -- Advance the pipeline
    done_stage := write_stage;
    if merge_stage.valid then
      write_stage := merge_stage;
      write_stage.word := merged;
    else
      clear_stage(write_stage);
    endif;
    merge_stage := enter;

    -- Free an entry once its data has left
    for f : slot_t do
      if slots[f].state = S_LEFT &
         (!FWD_COUNT_RULE | slots[f].fwd = 0) &
         (!RMW_HOLD_RULE | slots[f].rmw != RMW_OUT) then
        for k : line_t do
          if newest[k].valid & newest[k].slot = f then
            newest[k].valid := false;
            undefine newest[k].slot;
          endif;
        end;
        free_slot(f);
      endif;
    end;
  endrule;
endruleset;

-- Properties

liveness "writes reach DRAM and the read completes"
  forall s : slot_t do slots[s].state = S_FREE end &
  host_read.state != RD_WAIT & rmw_count = 0;
