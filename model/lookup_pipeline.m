-- lookup pipeline with commit tokens, cycle by cycle

const
  -- true selects the superseded rule (a commit lands in any idle slot of its
  -- own RAM once every earlier write has landed); it must fail the mix check
  OLD_COMMIT_RULE : false;

  COMMANDS : 3;
  RESULT_MAX : 1;
  QUEUE_DEPTH : 2;
  TOKEN_DEPTH : 2;
  GROUP : 2;

  -- read stages; the decode cycle before the last level gives the three-cycle
  -- window between record read and last read that the old rule needs to fail
  POS_D : 1;
  POS_R : 2;
  POS_M0 : 3;
  POS_M1 : 5;
  DEPTH : POS_M1;
  FAULT : RESULT_MAX + 1;
  SEQ_MAX : 3 * COMMANDS;

type
  pos_t : 1..DEPTH;
  index_t : 0..1;
  result_t : 0..RESULT_MAX;
  answer_t : 0..FAULT;
  version_t : 0..COMMANDS;
  seq_t : 0..SEQ_MAX;
  count_t : 0..SEQ_MAX;
  member_t : 0..GROUP - 1;

  ram_t : enum { SEL, DISP, REC, L0, L1 };
  kind_t : enum { INVALID, NODE, LEAF };
  life_t : enum { FREE, STAGED, LIVE, RETIRED, FENCED, STALE };
  slot_kind_t : enum { EMPTY, KEY, COMMIT, FENCE };

  -- sel: ptr is the bank; disp: ptr is the record slot; record: NODE with
  -- ptr the level-0 root and result the bin default
  cell_t : record
    kind : kind_t;
    ptr : index_t;
    result : result_t;
  end;

  entry_t : record
    value : cell_t;
    version : version_t;
  end;

  write_t : record
    ram : ram_t;
    index : index_t;
    value : cell_t;
    version : version_t;
    seq : seq_t;
  end;

  queue_t : record
    count : 0..QUEUE_DEPTH;
    item : array [0..QUEUE_DEPTH - 1] of write_t;
  end;

  -- the commits of one group in ring order; a member that has written is
  -- left undefined
  group_t : array [member_t] of write_t;

  token_t : record
    fence : boolean;
    seq : seq_t;
    group : group_t;
  end;

  table_t : array [ram_t] of array [index_t] of cell_t;

  slot_t : record
    kind : slot_kind_t;
    group : group_t;
    seq : seq_t;
    intake : version_t;
    ptr : index_t;
    default : result_t;
  end;

var
  -- hardware
  memory : array [ram_t] of array [index_t] of entry_t;
  pipe : array [pos_t] of slot_t;
  queue : array [ram_t] of queue_t;
  tokens : record
    count : 0..TOKEN_DEPTH;
    item : array [0..TOKEN_DEPTH - 1] of token_t;
  end;
  copy_pending : boolean;
  copy_write : write_t;
  scrub : record
    held : boolean;
    ram : ram_t;
    index : index_t;
    value : cell_t;
    version : version_t;
    dirty : boolean;
  end;

  -- ghost
  current : version_t;
  answers : array [version_t] of answer_t;
  outstanding : array [ram_t] of array [index_t] of count_t;

  -- software
  view : table_t;
  life : array [ram_t] of array [index_t] of life_t;
  issued : 0..COMMANDS;
  latest : version_t;
  fence_open : boolean;
  next_seq : seq_t;

-- geometry

function stage_of(r : ram_t) : pos_t;
begin
  if r = SEL | r = DISP then return POS_D;
  elsif r = REC then return POS_R;
  elsif r = L0 then return POS_M0;
  else return POS_M1;
  end;
end;

function has_queue(r : ram_t) : boolean;
begin
  return r = DISP | r = L0 | r = L1;
end;

function cell(k : kind_t; p : index_t; x : result_t) : cell_t;
var c : cell_t;
begin
  c.kind := k;
  c.ptr := p;
  c.result := x;
  return c;
end;

-- software view

function walk(table : table_t) : answer_t;
var slot : index_t; c : cell_t; d : result_t;
begin
  slot := table[DISP][table[SEL][0].ptr].ptr;
  c := table[REC][slot];
  if c.kind != NODE then return 0; end;
  d := c.result;
  c := table[L0][c.ptr];
  if c.kind = INVALID then return FAULT; end;
  if c.kind = NODE then
    c := table[L1][c.ptr];
    if c.kind != LEAF then return FAULT; end;
  end;
  if c.result != 0 then return c.result; end;
  return d;
end;

-- words reachable from the live slot, and words that a slot staged for a flip
-- or a staged node still points to; software frees neither
procedure relink();
var live_reach : array [ram_t] of array [index_t] of boolean;
    kept : array [ram_t] of array [index_t] of boolean; live : index_t; root : index_t;
begin
  for r : ram_t do
    for i : index_t do
      live_reach[r][i] := false;
      kept[r][i] := false;
    end;
  end;
  live := view[DISP][view[SEL][0].ptr].ptr;
  for s : index_t do
    if view[REC][s].kind = NODE & (s = live | life[REC][s] = STAGED) then
      root := view[REC][s].ptr;
      kept[L0][root] := true;
      if s = live then live_reach[L0][root] := true; end;
      if view[L0][root].kind = NODE then
        kept[L1][view[L0][root].ptr] := true;
        if s = live then live_reach[L1][view[L0][root].ptr] := true; end;
      end;
    end;
  end;
  for i : index_t do
    if life[L0][i] = STAGED & view[L0][i].kind = NODE then
      kept[L1][view[L0][i].ptr] := true;
    end;
  end;
  for r : ram_t do
    if r = L0 | r = L1 then
      for i : index_t do
        if kept[r][i] & life[r][i] != LIVE & life[r][i] != STAGED then
          error "software linked a word it had let go";
        end;
        if live_reach[r][i] then
          life[r][i] := LIVE;
        elsif !kept[r][i] & life[r][i] = LIVE then
          life[r][i] := RETIRED;
        end;
      end;
    end;
  end;
end;

function linkable(r : ram_t; i : index_t) : boolean;
begin
  return life[r][i] = STAGED | life[r][i] = LIVE;
end;

-- command issue

procedure post(r : ram_t; i : index_t; v : cell_t);
var w : write_t;
begin
  w.ram := r;
  w.index := i;
  w.value := v;
  w.version := latest + 1;
  w.seq := next_seq;
  next_seq := next_seq + 1;
  queue[r].item[queue[r].count] := w;
  queue[r].count := queue[r].count + 1;
  outstanding[r][i] := outstanding[r][i] + 1;
  view[r][i] := v;
end;

function carries(g : group_t; r : ram_t) : boolean;
begin
  for k : member_t do
    if !isundefined(g[k].ram) then
      if g[k].ram = r then return true; end;
    end;
  end;
  return false;
end;

function posted_open() : boolean;
begin
  return copy_pending | queue[DISP].count > 0 | queue[L0].count > 0 | queue[L1].count > 0;
end;

-- the group at the tail takes the commit unless it is closed: after a fence,
-- when full, before a second commit to one of its RAMs and before a commit
-- that waits for an earlier posted write
function joins(r : ram_t) : boolean;
var t : 0..TOKEN_DEPTH - 1;
begin
  if OLD_COMMIT_RULE | tokens.count = 0 | posted_open() then return false; end;
  t := tokens.count - 1;
  if tokens.item[t].fence | !isundefined(tokens.item[t].group[GROUP - 1].ram) then
    return false;
  end;
  return !carries(tokens.item[t].group, r);
end;

procedure commit(r : ram_t; i : index_t; v : cell_t);
var w : write_t; t : 0..TOKEN_DEPTH - 1; k : member_t;
begin
  latest := latest + 1;
  w.ram := r;
  w.index := i;
  w.value := v;
  w.version := latest;
  w.seq := next_seq;
  if joins(r) then
    t := tokens.count - 1;
    k := 0;
    while !isundefined(tokens.item[t].group[k].ram) do k := k + 1; end;
  else
    t := tokens.count;
    undefine tokens.item[t];
    tokens.item[t].fence := false;
    tokens.count := tokens.count + 1;
    k := 0;
  end;
  tokens.item[t].group[k] := w;
  tokens.item[t].seq := next_seq;
  next_seq := next_seq + 1;
  outstanding[r][i] := outstanding[r][i] + 1;
  view[r][i] := v;
end;

procedure close_version();
begin
  relink();
  answers[latest] := walk(view);
  issued := issued + 1;
end;

-- write ordering

function earlier_write(r : ram_t; i : index_t; s : seq_t) : boolean;
begin
  for q : ram_t do
    for k := 0 to QUEUE_DEPTH - 1 do
      if k < queue[q].count then
        if queue[q].item[k].ram = r & queue[q].item[k].index = i & queue[q].item[k].seq < s then
          return true;
        end;
      end;
    end;
  end;
  for k := 0 to TOKEN_DEPTH - 1 do
    if k < tokens.count then
      for m : member_t do
        if !isundefined(tokens.item[k].group[m].ram) then
          if tokens.item[k].group[m].ram = r & tokens.item[k].group[m].index = i &
             tokens.item[k].group[m].seq < s then
            return true;
          end;
        end;
      end;
    end;
  end;
  for p : pos_t do
    if pipe[p].kind = COMMIT then
      for m : member_t do
        if !isundefined(pipe[p].group[m].ram) then
          if pipe[p].group[m].ram = r & pipe[p].group[m].index = i & pipe[p].group[m].seq < s then
            return true;
          end;
        end;
      end;
    end;
  end;
  if copy_pending then
    if copy_write.ram = r & copy_write.index = i & copy_write.seq < s then
      return true;
    end;
  end;
  return false;
end;

function earlier_posted(s : seq_t) : boolean;
begin
  for q : ram_t do
    for k := 0 to QUEUE_DEPTH - 1 do
      if k < queue[q].count then
        if queue[q].item[k].seq < s then return true; end;
      end;
    end;
  end;
  if copy_pending then
    if copy_write.seq < s then return true; end;
  end;
  return false;
end;

function earlier_any(s : seq_t) : boolean;
begin
  if earlier_posted(s) then return true; end;
  for k := 0 to TOKEN_DEPTH - 1 do
    if k < tokens.count then
      if tokens.item[k].seq < s then return true; end;
    end;
  end;
  for p : pos_t do
    if pipe[p].kind = COMMIT then
      for m : member_t do
        if !isundefined(pipe[p].group[m].ram) then
          if pipe[p].group[m].seq < s then return true; end;
        end;
      end;
    end;
  end;
  return false;
end;

procedure land(w : write_t);
begin
  assert outstanding[w.ram][w.index] > 0 "write landed twice";
  assert !earlier_write(w.ram, w.index, w.seq) "writes to one word out of order";
  outstanding[w.ram][w.index] := outstanding[w.ram][w.index] - 1;
  memory[w.ram][w.index].value := w.value;
  memory[w.ram][w.index].version := w.version;
  assert outstanding[w.ram][w.index] > 0 | memory[w.ram][w.index].value = view[w.ram][w.index]
    "write lost";

  -- the captured word is never written back after this, so forget it
  if scrub.held & scrub.ram = w.ram & scrub.index = w.index then
    scrub.dirty := true;
    undefine scrub.value;
    undefine scrub.version;
  end;
end;

-- token head: commit or fence that every earlier posted write has passed;
-- hardware compares against the queue heads only
function head_ready() : boolean;
var s : seq_t;
begin
  if tokens.count = 0 then return false; end;
  s := tokens.item[0].seq;
  for q : ram_t do
    if queue[q].count > 0 then
      if queue[q].item[0].seq < s then return false; end;
    end;
  end;
  return !(copy_pending & copy_write.seq < s);
end;

function incoming(key : boolean) : slot_kind_t;
begin
  if key then return KEY; end;
  if head_ready() then
    if tokens.item[0].fence then return FENCE; end;
    if !OLD_COMMIT_RULE then return COMMIT; end;
  end;
  return EMPTY;
end;

-- a lookup whose walk has ended is removed, so a key slot still reads
function busy(r : ram_t; key : boolean) : boolean;
var p : pos_t; k : slot_kind_t;
begin
  p := stage_of(r);
  if p = 1 then
    k := incoming(key);
    if k = KEY then return true; end;
    return k = COMMIT & carries(tokens.item[0].group, r);
  end;
  if pipe[p - 1].kind = KEY then return true; end;
  return pipe[p - 1].kind = COMMIT & carries(pipe[p - 1].group, r);
end;

function commit_lands(key : boolean) : boolean;
begin
  if !OLD_COMMIT_RULE | !head_ready() then return false; end;
  if tokens.item[0].fence then return false; end;
  return !busy(tokens.item[0].group[0].ram, key);
end;

-- posted writes take the first idle slot of their RAM; under the old rule
-- an older commit to the same RAM goes first
function posted_lands(r : ram_t; key : boolean) : boolean;
begin
  if !has_queue(r) then return false; end;
  if queue[r].count = 0 | busy(r, key) then return false; end;
  if commit_lands(key) then
    if tokens.item[0].group[0].ram = r then return false; end;
  end;
  return true;
end;

-- the scrubber may use an idle slot that no write takes
function scrub_ok(r : ram_t; key : boolean) : boolean;
begin
  if r = SEL | busy(r, key) | posted_lands(r, key) then return false; end;
  if commit_lands(key) then
    if tokens.item[0].group[0].ram = r then return false; end;
  end;
  return true;
end;

procedure pop_token();
begin
  for k := 0 to TOKEN_DEPTH - 1 do
    if k + 1 < TOKEN_DEPTH then tokens.item[k] := tokens.item[k + 1]; end;
  end;
  undefine tokens.item[TOKEN_DEPTH - 1];
  tokens.count := tokens.count - 1;
end;

procedure pop_queue(r : ram_t);
begin
  for k := 0 to QUEUE_DEPTH - 1 do
    if k + 1 < QUEUE_DEPTH then queue[r].item[k] := queue[r].item[k + 1]; end;
  end;
  undefine queue[r].item[QUEUE_DEPTH - 1];
  queue[r].count := queue[r].count - 1;
end;

procedure vacate(p : pos_t);
begin
  undefine pipe[p];
  pipe[p].kind := EMPTY;
end;

-- a lookup is checked when its answer is known and then leaves the pipe
procedure finish(p : pos_t; a : answer_t);
var ok : boolean;
begin
  if !OLD_COMMIT_RULE then
    assert a = answers[pipe[p].intake] "lookup answer differs from its intake version";
  end;
  ok := false;
  for v := pipe[p].intake to current do
    if answers[v] = a then ok := true; end;
  end;
  assert ok "lookup answer matches no committed version";
  vacate(p);
end;

-- the version of each item is checked as it is read rather than kept
procedure note(p : pos_t; v : version_t);
begin
  if !OLD_COMMIT_RULE then
    assert v <= pipe[p].intake "lookup read an item newer than its intake version";
  end;
end;

procedure lookup_read(p : pos_t);
var e : entry_t; bank : index_t;
begin
  if p = POS_D then
    e := memory[SEL][0];
    note(p, e.version);
    bank := e.value.ptr;
    e := memory[DISP][bank];
    note(p, e.version);
    pipe[p].ptr := e.value.ptr;
  elsif p = POS_R then
    e := memory[REC][pipe[p].ptr];
    note(p, e.version);
    if e.value.kind != NODE then
      finish(p, 0);
    else
      pipe[p].default := e.value.result;
      pipe[p].ptr := e.value.ptr;
    end;
  elsif p = POS_M0 then
    e := memory[L0][pipe[p].ptr];
    note(p, e.version);
    if e.value.kind = INVALID then
      finish(p, FAULT);
    elsif e.value.kind = LEAF then
      if e.value.result != 0 then finish(p, e.value.result); else finish(p, pipe[p].default); end;
    else
      pipe[p].ptr := e.value.ptr;
    end;
  elsif p = POS_M1 then
    e := memory[L1][pipe[p].ptr];
    note(p, e.version);
    if e.value.kind != LEAF then
      finish(p, FAULT);
    elsif e.value.result != 0 then
      finish(p, e.value.result);
    else
      finish(p, pipe[p].default);
    end;
  end;
end;

procedure complete_fence(s : seq_t);
begin
  assert !earlier_any(s) "completion before an earlier write landed";
  assert fence_open "completion with no fence open";
  fence_open := false;
  for r : ram_t do
    for i : index_t do
      if life[r][i] = FENCED then
        if r = REC then life[r][i] := STALE; else life[r][i] := FREE; end;
      end;
    end;
  end;
end;

-- one clock, with or without a key offered, and with a scrub read that finds
-- a correctable error in one word, or none
ruleset key : boolean; scrubbing : boolean; scrub_target : ram_t; scrub_index : index_t do
rule "cycle"
  ((scrubbing & !scrub.held & scrub_ok(scrub_target, key)) |
  (!scrubbing & scrub_target = SEL & scrub_index = 0))
==>
var ready : boolean; toggled : boolean; head : token_t; w : write_t; r : ram_t; i : index_t;
    land_disp : boolean; land_l0 : boolean; land_l1 : boolean; land_commit : boolean;
    write_back : boolean;
begin
  write_back := false;
  if scrub.held then write_back := scrub_ok(scrub.ram, key); end;
  land_disp := posted_lands(DISP, key);
  land_l0 := posted_lands(L0, key);
  land_l1 := posted_lands(L1, key);
  land_commit := commit_lands(key);
  ready := head_ready();
  toggled := false;
  if ready then head := tokens.item[0]; end;

  -- shift and intake
  for p := DEPTH to 2 by -1 do
    pipe[p] := pipe[p - 1];
  end;
  vacate(1);
  if key then
    pipe[1].kind := KEY;
    pipe[1].intake := current;
  elsif !ready then
  elsif head.fence then
    pipe[1].kind := FENCE;
    pipe[1].seq := head.seq;
    pop_token();
  elsif !OLD_COMMIT_RULE then
    assert !earlier_posted(head.seq) "token entered before an earlier write landed";
    pipe[1].kind := COMMIT;
    pipe[1].group := head.group;
    cover "a group of two commits entered" !isundefined(head.group[GROUP - 1].ram);
    pop_token();
    for m : member_t do
      if !isundefined(head.group[m].ram) then current := current + 1; end;
    end;
  end;

  -- stage work
  for p : pos_t do
    if pipe[p].kind = KEY then
      lookup_read(p);
    elsif pipe[p].kind = COMMIT then
      for m : member_t do
        if !isundefined(pipe[p].group[m].ram) then
          if stage_of(pipe[p].group[m].ram) = p then
            w := pipe[p].group[m];
            undefine pipe[p].group[m];
            land(w);
            if w.ram = SEL then toggled := true; end;
          end;
        end;
      end;
      if forall m : member_t do isundefined(pipe[p].group[m].ram) endforall then
        vacate(p);
      else
        cover "a group wrote one RAM and went on to the next" p > 1 & !OLD_COMMIT_RULE;
      end;
    end;
  end;

  -- idle slots
  if land_disp then w := queue[DISP].item[0]; pop_queue(DISP); land(w); end;
  if land_l0 then w := queue[L0].item[0]; pop_queue(L0); land(w); end;
  if land_l1 then w := queue[L1].item[0]; pop_queue(L1); land(w); end;
  if land_commit then
    w := head.group[0];
    pop_token();
    assert !earlier_any(w.seq) "commit landed before an earlier write";
    land(w);
    current := current + 1;
    if w.ram = SEL then toggled := true; end;
  end;
  if write_back then
    if !scrub.dirty then
      memory[scrub.ram][scrub.index].value := scrub.value;
      memory[scrub.ram][scrub.index].version := scrub.version;
      assert outstanding[scrub.ram][scrub.index] > 0 |
             memory[scrub.ram][scrub.index].value = view[scrub.ram][scrub.index]
        "scrub write-back lost a write";
    end;
    undefine scrub;
    scrub.held := false;
  elsif scrubbing then
    scrub.held := true;
    scrub.ram := scrub_target;
    scrub.index := scrub_index;
    scrub.value := memory[scrub_target][scrub_index].value;
    scrub.version := memory[scrub_target][scrub_index].version;
    scrub.dirty := false;
  end;

  -- drain point
  if pipe[DEPTH].kind = FENCE then
    complete_fence(pipe[DEPTH].seq);
    vacate(DEPTH);
  elsif pipe[DEPTH].kind != EMPTY then
    error "slot reached the end of the pipe unfinished";
  end;

  -- copy-back after the toggle
  if toggled then
    assert copy_pending "toggle with no flip open";
    assert queue[DISP].count < QUEUE_DEPTH "no room for the copy-back";
    queue[DISP].item[queue[DISP].count] := copy_write;
    queue[DISP].count := queue[DISP].count + 1;
    copy_pending := false;
    undefine copy_write;
  end;
end;
end;

-- software

ruleset r : ram_t; i : index_t; x : result_t do
rule "post leaf"
  issued < COMMANDS & (r = L0 | r = L1) & life[r][i] = FREE & queue[r].count < QUEUE_DEPTH
==>
begin
  post(r, i, cell(LEAF, 0, x));
  life[r][i] := STAGED;
  issued := issued + 1;
end;
end;

ruleset i : index_t; j : index_t do
rule "post node"
  issued < COMMANDS & life[L0][i] = FREE & linkable(L1, j) & queue[L0].count < QUEUE_DEPTH
==>
begin
  post(L0, i, cell(NODE, j, 0));
  life[L0][i] := STAGED;
  issued := issued + 1;
end;
end;

ruleset r : ram_t; i : index_t; x : result_t do
rule "commit leaf in place"
  issued < COMMANDS & (r = L0 | r = L1) & life[r][i] = LIVE & tokens.count < TOKEN_DEPTH &
  view[r][i] != cell(LEAF, 0, x)
==>
begin
  commit(r, i, cell(LEAF, 0, x));
  close_version();
end;
end;

ruleset i : index_t; j : index_t do
rule "commit node in place"
  issued < COMMANDS & life[L0][i] = LIVE & linkable(L1, j) & tokens.count < TOKEN_DEPTH &
  view[L0][i] != cell(NODE, j, 0)
==>
begin
  commit(L0, i, cell(NODE, j, 0));
  close_version();
end;
end;

ruleset s : index_t; j : index_t; x : result_t do
rule "commit record"
  issued < COMMANDS & life[REC][s] = LIVE & linkable(L0, j) & tokens.count < TOKEN_DEPTH &
  view[REC][s] != cell(NODE, j, x)
==>
begin
  commit(REC, s, cell(NODE, j, x));
  close_version();
end;
end;

ruleset s : index_t do
rule "stage record for flip"
  issued < COMMANDS & life[REC][s] = FREE & tokens.count < TOKEN_DEPTH
==>
begin
  commit(REC, s, view[REC][view[DISP][view[SEL][0].ptr].ptr]);
  life[REC][s] := STAGED;
  close_version();
end;
end;

ruleset s : index_t do
rule "flip"
  issued < COMMANDS & life[REC][s] = STAGED & !copy_pending &
  queue[DISP].count < QUEUE_DEPTH & tokens.count < TOKEN_DEPTH
==>
var old_bank : index_t; new_bank : index_t; old_slot : index_t;
begin
  old_bank := view[SEL][0].ptr;
  new_bank := 1 - old_bank;
  old_slot := view[DISP][old_bank].ptr;
  post(DISP, new_bank, cell(INVALID, s, 0));
  commit(SEL, 0, cell(INVALID, new_bank, 0));
  copy_write.ram := DISP;
  copy_write.index := old_bank;
  copy_write.value := cell(INVALID, s, 0);
  copy_write.version := latest;
  copy_write.seq := next_seq;
  next_seq := next_seq + 1;
  copy_pending := true;
  outstanding[DISP][old_bank] := outstanding[DISP][old_bank] + 1;
  view[DISP][old_bank] := cell(INVALID, s, 0);
  life[REC][old_slot] := RETIRED;
  life[REC][s] := LIVE;
  close_version();
end;
end;

ruleset s : index_t do
rule "invalidate vacated slot"
  issued < COMMANDS & life[REC][s] = STALE & tokens.count < TOKEN_DEPTH
==>
begin
  commit(REC, s, cell(INVALID, 0, 0));
  life[REC][s] := FREE;
  close_version();
end;
end;

rule "fence"
  issued < COMMANDS & !fence_open & tokens.count < TOKEN_DEPTH
==>
begin
  tokens.item[tokens.count].fence := true;
  tokens.item[tokens.count].seq := next_seq;
  next_seq := next_seq + 1;
  tokens.count := tokens.count + 1;
  for r : ram_t do
    for i : index_t do
      if life[r][i] = RETIRED then life[r][i] := FENCED; end;
    end;
  end;
  fence_open := true;
  issued := issued + 1;
end;

-- one bin, its record in slot 0, root L0[0] a node over the leaf L1[0]
procedure reset();
begin
  for r : ram_t do
    for i : index_t do
      view[r][i] := cell(INVALID, 0, 0);
      life[r][i] := FREE;
      outstanding[r][i] := 0;
    end;
    undefine queue[r];
    queue[r].count := 0;
  end;
  view[SEL][0] := cell(INVALID, 0, 0);
  view[DISP][0] := cell(INVALID, 0, 0);
  view[DISP][1] := cell(INVALID, 0, 0);
  view[REC][0] := cell(NODE, 0, 0);
  view[L0][0] := cell(NODE, 0, 0);
  view[L1][0] := cell(LEAF, 0, 1);
  for r : ram_t do
    for i : index_t do
      memory[r][i].value := view[r][i];
      memory[r][i].version := 0;
      life[r][i] := FREE;
    end;
  end;
  life[SEL][0] := LIVE;
  life[DISP][0] := LIVE;
  life[DISP][1] := LIVE;
  life[REC][0] := LIVE;
  life[L0][0] := LIVE;
  life[L1][0] := LIVE;

  for p : pos_t do
    vacate(p);
  end;
  undefine tokens;
  tokens.count := 0;
  copy_pending := false;
  undefine copy_write;
  undefine scrub;
  scrub.held := false;

  current := 0;
  undefine answers;
  answers[0] := walk(view);
  issued := 0;
  latest := 0;
  fence_open := false;
  next_seq := 0;
end;

startstate "one record"
begin
  reset();
end;

-- slot 1 already holds a copy of the record, so a flip takes one command
startstate "record staged for a flip"
begin
  reset();
  view[REC][1] := view[REC][0];
  memory[REC][1].value := view[REC][0];
  life[REC][1] := STAGED;
end;
