-- update commands, queues, tokens, fences and completions as messages

const
  -- commands after a fence wait for its completion, as the specification states
  FENCE_BARRIER : true;

  COMMANDS : 5;
  RING_DEPTH : 2;
  QUEUE_DEPTH : 2;
  COMMIT_DEPTH : 2;
  TOKEN_DEPTH : 2;
  COMPLETION_DEPTH : 1;
  FENCES : 2;
  BUBBLE : 2;

  -- the directory reads at the first position, both levels at the second;
  -- the lookup pipeline model keeps the reads apart cycle by cycle
  POS_D : 1;
  POS_R : 1;
  POS_M0 : 2;
  POS_M1 : 2;
  DEPTH : 2;
  SEQ_MAX : 15;

type
  pos_t : 1..DEPTH;
  index_t : 0..1;
  seq_t : 0..SEQ_MAX;
  count_t : 0..7;

  -- DISP holds the entry of the bucket that the key hashes to, OTHER the
  -- entry of a second bucket that only ever flips
  ram_t : enum { SEL, DISP, OTHER, REC, L0, L1 };
  kind_t : enum { INVALID, NODE, LEAF };
  life_t : enum { FREE, STAGED, LIVE, RETIRED, FENCED_1, FENCED_2, STALE };
  opcode_t : enum { NODE_WRITE, RECORD_WRITE, FLIP, FENCE_CMD };
  slot_kind_t : enum { EMPTY, KEY, COMMIT, FENCE };
  flip_t : enum { FLIP_IDLE, FLIP_TOGGLE };

  -- sel: ptr is the bank; disp, other: ptr is the slot; record: NODE with ptr
  -- the level-0 root; leaf contents are not modeled
  cell_t : record
    kind : kind_t;
    ptr : index_t;
  end;

  table_t : array [ram_t] of array [index_t] of cell_t;
  life_table_t : array [ram_t] of array [index_t] of life_t;

  command_t : record
    op : opcode_t;
    ram : ram_t;
    index : index_t;
    value : cell_t;
    commit : boolean;
    expect_disp : index_t;
    expect_other : index_t;
  end;

  -- a toggle also carries the entries that its new bank must hold (ghost)
  write_t : record
    ram : ram_t;
    index : index_t;
    value : cell_t;
    seq : seq_t;
    expect_disp : index_t;
    expect_other : index_t;
  end;

  queue_t : record
    count : 0..QUEUE_DEPTH;
    item : array [0..QUEUE_DEPTH - 1] of write_t;
  end;

  commit_queue_t : record
    count : 0..COMMIT_DEPTH;
    item : array [0..COMMIT_DEPTH - 1] of write_t;
  end;

  -- a token names the RAM whose commit queue head it writes
  token_t : record
    fence : boolean;
    ram : ram_t;
    seq : seq_t;
  end;

  -- the words a lookup will still read
  path_t : record
    slot : index_t;
    root : index_t;
    leaf : index_t;
  end;

  slot_t : record
    kind : slot_kind_t;
    token : token_t;
    path : path_t;
  end;

var
  -- software
  view : table_t;
  life : life_table_t;
  fences_open : 0..FENCES;
  ring : record
    count : 0..RING_DEPTH;
    item : array [0..RING_DEPTH - 1] of command_t;
  end;
  completions : 0..COMPLETION_DEPTH;
  issued : 0..COMMANDS;

  -- update engine
  next_seq : seq_t;
  tokens : record
    count : 0..TOKEN_DEPTH;
    item : array [0..TOKEN_DEPTH - 1] of token_t;
  end;
  flip : flip_t;
  copy_write : write_t;
  barrier : boolean;
  held_completion : boolean;

  -- units and pipeline
  memory : table_t;
  queue : array [ram_t] of queue_t;
  commits : array [ram_t] of commit_queue_t;
  pipe : array [pos_t] of slot_t;
  admitted : 0..BUBBLE;
  full_load : boolean;

  -- ghost
  pending : array [ram_t] of array [index_t] of count_t;

-- geometry

function stage_of(r : ram_t) : pos_t;
begin
  if r = SEL | r = DISP | r = OTHER then return POS_D;
  elsif r = REC then return POS_R;
  elsif r = L0 then return POS_M0;
  else return POS_M1;
  end;
end;

-- both directory banks sit in one RAM with one posted-write queue
function queue_of(r : ram_t) : ram_t;
begin
  if r = OTHER then return DISP; end;
  return r;
end;

function cell(k : kind_t; p : index_t) : cell_t;
var c : cell_t;
begin
  c.kind := k;
  c.ptr := p;
  return c;
end;

function walk(t : table_t) : path_t;
var w : path_t;
begin
  undefine w;
  w.slot := t[DISP][t[SEL][0].ptr].ptr;
  if t[REC][w.slot].kind = NODE then
    w.root := t[REC][w.slot].ptr;
    if t[L0][w.root].kind = NODE then
      w.leaf := t[L0][w.root].ptr;
    end;
  end;
  return w;
end;

function ahead(w : path_t; r : ram_t; i : index_t) : boolean;
begin
  if r = L0 then return !isundefined(w.root) & w.root = i;
  elsif r = L1 then return !isundefined(w.leaf) & w.leaf = i;
  else return false;
  end;
end;

function last_read(w : path_t) : pos_t;
begin
  if !isundefined(w.leaf) then return POS_M1;
  elsif !isundefined(w.root) then return POS_M0;
  else return POS_R;
  end;
end;

-- software view

-- words reachable from the live slot, and words that a slot staged for a flip
-- or a staged node still points to; software frees neither
procedure relink();
var live_reach : array [ram_t] of array [index_t] of boolean;
    kept : array [ram_t] of array [index_t] of boolean; w : path_t; root : index_t;
begin
  for r : ram_t do
    for i : index_t do
      live_reach[r][i] := false;
      kept[r][i] := false;
    end;
  end;
  w := walk(view);
  for s : index_t do
    if view[REC][s].kind = NODE & (s = w.slot | life[REC][s] = STAGED) then
      root := view[REC][s].ptr;
      kept[L0][root] := true;
      if s = w.slot then live_reach[L0][root] := true; end;
      if view[L0][root].kind = NODE then
        kept[L1][view[L0][root].ptr] := true;
        if s = w.slot then live_reach[L1][view[L0][root].ptr] := true; end;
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

function ring_open() : boolean;
begin
  return ring.count < RING_DEPTH & issued < COMMANDS;
end;

procedure send(op : opcode_t; r : ram_t; i : index_t; v : cell_t; c : boolean);
var k : 0..RING_DEPTH - 1;
begin
  k := ring.count;
  undefine ring.item[k];
  ring.item[k].op := op;
  ring.item[k].ram := r;
  ring.item[k].index := i;
  ring.item[k].value := v;
  ring.item[k].commit := c;
  ring.count := ring.count + 1;
  issued := issued + 1;
  if op = NODE_WRITE | op = RECORD_WRITE then
    pending[r][i] := pending[r][i] + 1;
    view[r][i] := v;
  end;
end;

-- write ordering

function earlier_posted(s : seq_t) : boolean;
begin
  for q : ram_t do
    for k := 0 to QUEUE_DEPTH - 1 do
      if k < queue[q].count then
        if queue[q].item[k].seq < s then return true; end;
      end;
    end;
  end;
  if flip = FLIP_TOGGLE then
    if copy_write.seq < s then return true; end;
  end;
  return false;
end;

function earlier_any(s : seq_t) : boolean;
begin
  if earlier_posted(s) then return true; end;
  for q : ram_t do
    for k := 0 to COMMIT_DEPTH - 1 do
      if k < commits[q].count then
        if commits[q].item[k].seq < s then return true; end;
      end;
    end;
  end;
  return false;
end;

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
    for k := 0 to COMMIT_DEPTH - 1 do
      if k < commits[q].count then
        if commits[q].item[k].ram = r & commits[q].item[k].index = i & commits[q].item[k].seq < s then
          return true;
        end;
      end;
    end;
  end;
  if flip = FLIP_TOGGLE then
    if copy_write.ram = r & copy_write.index = i & copy_write.seq < s then return true; end;
  end;
  return false;
end;

-- the table a key admitted now will read: memory with the commits of every
-- token ahead of it that has not written yet
function version() : table_t;
var t : table_t; n : array [ram_t] of count_t; r : ram_t;
begin
  t := memory;
  for q : ram_t do
    n[q] := 0;
  end;
  for p := DEPTH to 1 by -1 do
    if pipe[p].kind = COMMIT then
      r := pipe[p].token.ram;
      if p <= stage_of(r) then
        t[r][commits[r].item[n[r]].index] := commits[r].item[n[r]].value;
        n[r] := n[r] + 1;
      end;
    end;
  end;
  return t;
end;

procedure land(w : write_t; posted : boolean);
begin
  if pending[w.ram][w.index] = 0 then
    error "write landed twice";
  end;
  assert !earlier_write(w.ram, w.index, w.seq) "writes to one word out of order";
  if posted then
    for p : pos_t do
      if pipe[p].kind = KEY & p < stage_of(w.ram) then
        assert !ahead(pipe[p].path, w.ram, w.index)
          "posted write to a word that a lookup in flight can reach";
      end;
    end;
  end;
  pending[w.ram][w.index] := pending[w.ram][w.index] - 1;
  memory[w.ram][w.index] := w.value;
  assert pending[w.ram][w.index] > 0 | memory[w.ram][w.index] = view[w.ram][w.index] "write lost";
end;

-- the update engine sends the token at the head once every posted write
-- before it has landed; it compares against the queue heads only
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
  if flip = FLIP_TOGGLE then
    if copy_write.seq < s then return false; end;
  end;
  return true;
end;

function waiting() : boolean;
begin
  return tokens.count > 0 | flip = FLIP_TOGGLE |
         queue[DISP].count > 0 | queue[L0].count > 0 | queue[L1].count > 0;
end;

function busy(r : ram_t) : boolean;
var p : pos_t;
begin
  p := stage_of(r);
  if pipe[p].kind = KEY then return true; end;
  return pipe[p].kind = COMMIT & pipe[p].token.ram = r;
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

procedure push_queue(w : write_t);
var q : ram_t;
begin
  q := queue_of(w.ram);
  queue[q].item[queue[q].count] := w;
  queue[q].count := queue[q].count + 1;
end;

procedure push_commit(w : write_t);
begin
  commits[w.ram].item[commits[w.ram].count] := w;
  commits[w.ram].count := commits[w.ram].count + 1;
end;

procedure pop_commit(r : ram_t);
begin
  for k := 0 to COMMIT_DEPTH - 1 do
    if k + 1 < COMMIT_DEPTH then commits[r].item[k] := commits[r].item[k + 1]; end;
  end;
  undefine commits[r].item[COMMIT_DEPTH - 1];
  commits[r].count := commits[r].count - 1;
end;

procedure vacate(p : pos_t);
begin
  undefine pipe[p];
  pipe[p].kind := EMPTY;
end;

-- sequence numbers count from the oldest write still open
procedure renumber();
var m : seq_t;
begin
  m := next_seq;
  for q : ram_t do
    for k := 0 to QUEUE_DEPTH - 1 do
      if k < queue[q].count then
        if queue[q].item[k].seq < m then m := queue[q].item[k].seq; end;
      end;
    end;
    for k := 0 to COMMIT_DEPTH - 1 do
      if k < commits[q].count then
        if commits[q].item[k].seq < m then m := commits[q].item[k].seq; end;
      end;
    end;
  end;
  for k := 0 to TOKEN_DEPTH - 1 do
    if k < tokens.count then
      if tokens.item[k].seq < m then m := tokens.item[k].seq; end;
    end;
  end;
  for p : pos_t do
    if pipe[p].kind = COMMIT | pipe[p].kind = FENCE then
      if pipe[p].token.seq < m then m := pipe[p].token.seq; end;
    end;
  end;
  if flip = FLIP_TOGGLE then
    if copy_write.seq < m then m := copy_write.seq; end;
  end;
  if m = 0 then return; end;

  for q : ram_t do
    for k := 0 to QUEUE_DEPTH - 1 do
      if k < queue[q].count then
        queue[q].item[k].seq := queue[q].item[k].seq - m;
      end;
    end;
    for k := 0 to COMMIT_DEPTH - 1 do
      if k < commits[q].count then
        commits[q].item[k].seq := commits[q].item[k].seq - m;
      end;
    end;
  end;
  for k := 0 to TOKEN_DEPTH - 1 do
    if k < tokens.count then
      tokens.item[k].seq := tokens.item[k].seq - m;
    end;
  end;
  for p : pos_t do
    if pipe[p].kind = COMMIT | pipe[p].kind = FENCE then
      pipe[p].token.seq := pipe[p].token.seq - m;
    end;
  end;
  if flip = FLIP_TOGGLE then
    copy_write.seq := copy_write.seq - m;
  end;
  next_seq := next_seq - m;
end;

function new_write(r : ram_t; i : index_t; v : cell_t) : write_t;
var w : write_t;
begin
  undefine w;
  w.ram := r;
  w.index := i;
  w.value := v;
  w.seq := next_seq;
  return w;
end;

procedure push_token(f : boolean; r : ram_t);
begin
  tokens.item[tokens.count].fence := f;
  tokens.item[tokens.count].ram := r;
  tokens.item[tokens.count].seq := next_seq;
  tokens.count := tokens.count + 1;
end;

-- update engine

function decode_ok() : boolean;
var c : command_t;
begin
  if ring.count = 0 then return false; end;
  if FENCE_BARRIER & barrier then return false; end;
  c := ring.item[0];
  if c.op = NODE_WRITE & !c.commit then
    return queue[c.ram].count < QUEUE_DEPTH;
  elsif c.op = FLIP then
    -- a flip starts once the copy-back of the one before has landed
    return flip = FLIP_IDLE & queue[DISP].count = 0 & commits[SEL].count < COMMIT_DEPTH &
           tokens.count < TOKEN_DEPTH;
  elsif c.op = FENCE_CMD then
    return tokens.count < TOKEN_DEPTH;
  else
    return commits[c.ram].count < COMMIT_DEPTH & tokens.count < TOKEN_DEPTH;
  end;
end;

rule "decode"
  decode_ok()
==>
var c : command_t; old_bank : index_t; w : write_t;
begin
  c := ring.item[0];
  for k := 0 to RING_DEPTH - 1 do
    if k + 1 < RING_DEPTH then ring.item[k] := ring.item[k + 1]; end;
  end;
  undefine ring.item[RING_DEPTH - 1];
  ring.count := ring.count - 1;

  if c.op = NODE_WRITE & !c.commit then
    push_queue(new_write(c.ram, c.index, c.value));
    next_seq := next_seq + 1;
  elsif c.op = FLIP then
    -- entry into the inactive bank, toggle, and a copy-back that waits for
    -- the toggle; the other bucket's entry is copied along unchanged
    old_bank := memory[SEL][0].ptr;
    push_queue(new_write(c.ram, 1 - old_bank, c.value));
    next_seq := next_seq + 1;
    w := new_write(SEL, 0, cell(INVALID, 1 - old_bank));
    w.expect_disp := c.expect_disp;
    w.expect_other := c.expect_other;
    push_commit(w);
    push_token(false, SEL);
    next_seq := next_seq + 1;
    copy_write := new_write(c.ram, old_bank, c.value);
    next_seq := next_seq + 1;
    flip := FLIP_TOGGLE;
  elsif c.op = FENCE_CMD then
    push_token(true, SEL);
    next_seq := next_seq + 1;
    barrier := true;
  else
    push_commit(new_write(c.ram, c.index, c.value));
    push_token(false, c.ram);
    next_seq := next_seq + 1;
  end;
  renumber();
end;

-- every write before the fence has landed and every lookup admitted before
-- its token has finished reading
procedure complete(p : pos_t);
begin
  assert !earlier_any(pipe[p].token.seq) "completion before an earlier write landed";
  for q : pos_t do
    if q > p then
      assert pipe[q].kind != KEY "completion before the drain";
    end;
  end;
end;

rule "write held completion"
  held_completion & completions < COMPLETION_DEPTH
==>
begin
  held_completion := false;
  completions := completions + 1;
  barrier := false;
end;

-- one clock; under full load a key is offered in every cycle
ruleset key : boolean do
rule "cycle"
  key | !full_load
==>
var admit : boolean; ready : boolean; head : token_t; w : write_t; t : table_t;
    land_queue : array [ram_t] of boolean; toggled : boolean;
begin
  toggled := false;
  admit := key & !(admitted = BUBBLE & waiting());
  if admit & full_load then
    if admitted < BUBBLE then admitted := admitted + 1; end;
  else
    admitted := 0;
  end;
  ready := head_ready();
  if ready then head := tokens.item[0]; end;

  -- shift and intake
  for p := DEPTH to 2 by -1 do
    pipe[p] := pipe[p - 1];
  end;
  vacate(1);
  if admit then
    t := version();
    pipe[1].kind := KEY;
    pipe[1].path := walk(t);
    for k := 0 to QUEUE_DEPTH - 1 do
      if k < queue[L0].count then
        assert !ahead(pipe[1].path, L0, queue[L0].item[k].index)
          "lookup can reach a word whose posted write is queued";
      end;
      if k < queue[L1].count then
        assert !ahead(pipe[1].path, L1, queue[L1].item[k].index)
          "lookup can reach a word whose posted write is queued";
      end;
    end;
  elsif ready then
    assert !earlier_posted(head.seq) "token entered before an earlier posted write landed";
    if head.fence then pipe[1].kind := FENCE; else pipe[1].kind := COMMIT; end;
    pipe[1].token := head;
    pop_token();
  end;

  -- tokens write the head of their commit queue
  for p : pos_t do
    if pipe[p].kind = COMMIT then
      if stage_of(pipe[p].token.ram) = p then
        if commits[pipe[p].token.ram].count = 0 then
          error "token with no commit queued";
        end;
        w := commits[pipe[p].token.ram].item[0];
        assert w.seq = pipe[p].token.seq "token wrote another commit";
        pop_commit(w.ram);
        land(w, false);
        vacate(p);
        if w.ram = SEL then
          if flip != FLIP_TOGGLE then
            error "toggle with no flip open";
          end;
          assert memory[DISP][w.value.ptr].ptr = w.expect_disp &
                 memory[OTHER][w.value.ptr].ptr = w.expect_other
            "bank made active without every entry of its flips";
          toggled := true;
        end;
      end;
    end;
  end;

  -- posted writes take idle slots
  for r : ram_t do
    land_queue[r] := false;
    if queue[r].count > 0 then
      if !busy(queue[r].item[0].ram) then land_queue[r] := true; end;
    end;
  end;
  for r : ram_t do
    if land_queue[r] then
      w := queue[r].item[0];
      pop_queue(r);
      land(w, true);
    end;
  end;

  -- the copy-back is queued after the toggle's cycle
  if toggled then
    push_queue(copy_write);
    undefine copy_write;
    flip := FLIP_IDLE;
  end;

  -- a lookup keeps only the words still ahead of it and leaves after its
  -- last read; the fence completes at the last read stage
  for p : pos_t do
    if pipe[p].kind = KEY then
      if last_read(pipe[p].path) = p then
        vacate(p);
      else
        if p >= POS_R then undefine pipe[p].path.slot; end;
        if p >= POS_M0 then undefine pipe[p].path.root; end;
      end;
    end;
  end;
  if pipe[DEPTH].kind = FENCE then
    complete(DEPTH);
    vacate(DEPTH);
    if completions < COMPLETION_DEPTH then
      completions := completions + 1;
      barrier := false;
    else
      held_completion := true;
    end;
  end;
  renumber();
end;
end;

-- software: commands that follow the rules of the specification

ruleset r : ram_t; i : index_t do
rule "post leaf"
  (r = L0 | r = L1) & life[r][i] = FREE & ring_open()
==>
begin
  send(NODE_WRITE, r, i, cell(LEAF, 0), false);
  life[r][i] := STAGED;
end;
end;

ruleset i : index_t; j : index_t do
rule "post node"
  life[L0][i] = FREE & linkable(L1, j) & ring_open()
==>
begin
  send(NODE_WRITE, L0, i, cell(NODE, j), false);
  life[L0][i] := STAGED;
end;
end;

ruleset r : ram_t; i : index_t do
rule "commit leaf in place"
  (r = L0 | r = L1) & life[r][i] = LIVE & ring_open()
==>
begin
  send(NODE_WRITE, r, i, cell(LEAF, 0), true);
  relink();
end;
end;

ruleset i : index_t; j : index_t do
rule "commit node in place"
  life[L0][i] = LIVE & linkable(L1, j) & ring_open() & view[L0][i] != cell(NODE, j)
==>
begin
  send(NODE_WRITE, L0, i, cell(NODE, j), true);
  relink();
end;
end;

ruleset s : index_t; j : index_t do
rule "commit record"
  life[REC][s] = LIVE & linkable(L0, j) & ring_open() & view[REC][s] != cell(NODE, j)
==>
begin
  send(RECORD_WRITE, REC, s, cell(NODE, j), true);
  relink();
end;
end;

ruleset s : index_t do
rule "stage record for flip"
  life[REC][s] = FREE & ring_open()
==>
var w : path_t;
begin
  w := walk(view);
  send(RECORD_WRITE, REC, s, view[REC][w.slot], true);
  life[REC][s] := STAGED;
end;
end;

procedure send_flip(r : ram_t; s : index_t);
begin
  send(FLIP, r, 0, cell(INVALID, s), true);
  pending[r][0] := pending[r][0] + 1;
  pending[r][1] := pending[r][1] + 1;
  pending[SEL][0] := pending[SEL][0] + 1;
  view[SEL][0] := cell(INVALID, 1 - view[SEL][0].ptr);
  view[r][0] := cell(INVALID, s);
  view[r][1] := cell(INVALID, s);
  ring.item[ring.count - 1].expect_disp := view[DISP][0].ptr;
  ring.item[ring.count - 1].expect_other := view[OTHER][0].ptr;
end;

ruleset s : index_t do
rule "flip"
  life[REC][s] = STAGED & ring_open()
==>
var old_slot : index_t;
begin
  old_slot := view[DISP][view[SEL][0].ptr].ptr;
  send_flip(DISP, s);
  life[REC][old_slot] := RETIRED;
  life[REC][s] := LIVE;
  relink();
end;
end;

rule "flip the other bucket"
  ring_open()
==>
begin
  send_flip(OTHER, 1 - view[OTHER][view[SEL][0].ptr].ptr);
end;

ruleset s : index_t do
rule "invalidate vacated slot"
  life[REC][s] = STALE & ring_open()
==>
begin
  send(RECORD_WRITE, REC, s, cell(INVALID, 0), true);
  life[REC][s] := FREE;
end;
end;

rule "fence"
  fences_open < FENCES & ring_open()
==>
begin
  send(FENCE_CMD, SEL, 0, cell(INVALID, 0), false);
  fences_open := fences_open + 1;
  for r : ram_t do
    for i : index_t do
      if life[r][i] = RETIRED then
        if fences_open = 1 then life[r][i] := FENCED_1; else life[r][i] := FENCED_2; end;
      end;
    end;
  end;
end;

rule "take completion"
  completions > 0
==>
begin
  if fences_open = 0 then
    error "completion with no fence open";
  end;
  completions := completions - 1;
  fences_open := fences_open - 1;
  for r : ram_t do
    for i : index_t do
      if life[r][i] = FENCED_1 then
        if r = REC then life[r][i] := STALE; else life[r][i] := FREE; end;
      elsif life[r][i] = FENCED_2 then
        life[r][i] := FENCED_1;
      end;
    end;
  end;
end;

-- one bin, its record in slot 0, root L0[0] a node over the leaf L1[0]
procedure reset(load : boolean);
begin
  for r : ram_t do
    for i : index_t do
      view[r][i] := cell(INVALID, 0);
      life[r][i] := FREE;
      pending[r][i] := 0;
    end;
    undefine queue[r];
    queue[r].count := 0;
    undefine commits[r];
    commits[r].count := 0;
  end;
  view[REC][0] := cell(NODE, 0);
  view[L0][0] := cell(NODE, 0);
  view[L1][0] := cell(LEAF, 0);
  life[REC][0] := LIVE;
  life[L0][0] := LIVE;
  life[L1][0] := LIVE;
  memory := view;
  fences_open := 0;
  undefine ring;
  ring.count := 0;
  completions := 0;
  issued := 0;

  next_seq := 0;
  undefine tokens;
  tokens.count := 0;
  flip := FLIP_IDLE;
  undefine copy_write;
  barrier := false;
  held_completion := false;

  for p : pos_t do
    vacate(p);
  end;
  admitted := 0;
  full_load := load;
end;

function quiet() : boolean;
begin
  return ring.count = 0 & tokens.count = 0 & flip = FLIP_IDLE & completions = 0 &
         !held_completion & fences_open = 0 &
         (forall r : ram_t do queue[r].count = 0 & commits[r].count = 0 endforall) &
         (forall p : pos_t do pipe[p].kind != COMMIT & pipe[p].kind != FENCE endforall);
end;

-- once the last command has drained the run starts over
rule "start over"
  issued = COMMANDS & quiet()
==>
begin
  reset(full_load);
end;

ruleset load : boolean do
startstate
begin
  reset(load);
end;
end;

liveness "every command completes"
  quiet();
