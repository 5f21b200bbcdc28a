-- update commands, commit groups, fences and completions as messages

const
  -- true selects the superseded reuse rule (a word is reused after the
  -- completion of any fence that follows the commit that unlinked it, even if
  -- a later commit linked it again); it must fail the reach checks
  OLD_REUSE_RULE : false;

  COMMANDS : 4;
  TARGETS : 2;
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
  target_t : 0..TARGETS - 1;
  seq_t : 0..SEQ_MAX;
  count_t : 0..7;

  -- DISP holds the entry of the bucket that the key hashes to, OTHER the
  -- entry of a second bucket that only ever flips
  ram_t : enum { SEL, DISP, OTHER, REC, L0, L1 };
  kind_t : enum { INVALID, NODE, LEAF };
  life_t : enum { FREE, STAGED, LIVE, RETIRED, FENCED_1, FENCED_2, STALE };
  opcode_t : enum { NODE_WRITE, RECORD_WRITE, FLIP, FENCE_CMD };
  slot_kind_t : enum { EMPTY, KEY, TOKEN };
  flip_t : enum { FLIP_IDLE, FLIP_TOGGLE };
  completion_t : enum { FENCE_DONE, ERROR_DONE };

  -- sel: ptr is the bank; disp, other: ptr is the slot; record: NODE with ptr
  -- the level-0 root; leaf contents are not modeled
  cell_t : record
    kind : kind_t;
    ptr : index_t;
  end;

  table_t : array [ram_t] of array [index_t] of cell_t;
  life_table_t : array [ram_t] of array [index_t] of life_t;

  target_rec_t : record
    ram : ram_t;
    index : index_t;
    value : cell_t;
    commit : boolean;
  end;

  -- a node command is open while software still adds targets; a cut command
  -- has its fetch fail on the beat of its second target
  command_t : record
    op : opcode_t;
    count : 0..TARGETS;
    open : boolean;
    cut : boolean;
    target : array [target_t] of target_rec_t;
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

  -- a token writes the commit queue head of every RAM in its mask; seq is
  -- the number of its last member
  token_t : record
    fence : boolean;
    mask : array [ram_t] of boolean;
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
  halt_expected : boolean;
  ring : record
    count : 0..RING_DEPTH;
    item : array [0..RING_DEPTH - 1] of command_t;
  end;
  completions : record
    count : 0..COMPLETION_DEPTH;
    item : array [0..COMPLETION_DEPTH - 1] of completion_t;
  end;
  issued : 0..COMMANDS;

  -- update engine
  next_seq : seq_t;
  beat : 0..TARGETS;
  held : record
    count : 0..TARGETS;
    item : array [target_t] of write_t;
  end;
  tokens : record
    count : 0..TOKEN_DEPTH;
    item : array [0..TOKEN_DEPTH - 1] of token_t;
  end;
  flip : flip_t;
  copy_write : write_t;
  drained : 0..FENCES;
  error_wait : boolean;
  halted : boolean;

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

function fenced(l : life_t) : boolean;
begin
  return l = RETIRED | l = FENCED_1 | l = FENCED_2;
end;

-- words reachable from the live slot, and words that a slot staged for a flip
-- or a staged node still points to; software frees neither, and a retired
-- word that is linked again loses the fences that covered it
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
        if (live_reach[r][i] | (kept[r][i] & !OLD_REUSE_RULE)) &
           (life[r][i] = FREE | life[r][i] = STALE) then
          error "software linked a word it had let go";
        end;
        if live_reach[r][i] then
          cover "a retired word linked again before a fence freed it" fenced(life[r][i]);
          if !(OLD_REUSE_RULE & fenced(life[r][i])) then life[r][i] := LIVE; end;
        elsif kept[r][i] then
          if !OLD_REUSE_RULE & fenced(life[r][i]) then life[r][i] := LIVE; end;
        elsif life[r][i] = LIVE then
          life[r][i] := RETIRED;
        end;
      end;
    end;
  end;
end;

-- a word may be linked while software has not let it go, and a node only
-- while its own child is still held
function linkable(r : ram_t; i : index_t) : boolean;
begin
  if life[r][i] = FREE | life[r][i] = STALE then return false; end;
  if r = L0 & view[L0][i].kind = NODE then
    return life[L1][view[L0][i].ptr] != FREE;
  end;
  return true;
end;

function ring_open() : boolean;
begin
  if halt_expected | issued = COMMANDS then return false; end;
  if ring.count = 0 then return true; end;
  return ring.count < RING_DEPTH & !ring.item[ring.count - 1].open;
end;

-- room for one more target in the open node command, or for a new one
function target_open() : boolean;
begin
  if ring.count > 0 then
    if ring.item[ring.count - 1].open then return issued < COMMANDS; end;
  end;
  return ring_open();
end;

function nothing_open() : boolean;
begin
  if ring.count = 0 then return true; end;
  return !ring.item[ring.count - 1].open;
end;

procedure send(op : opcode_t; r : ram_t; i : index_t; v : cell_t; c : boolean);
var k : 0..RING_DEPTH - 1;
begin
  k := ring.count;
  undefine ring.item[k];
  ring.item[k].op := op;
  ring.item[k].count := 1;
  ring.item[k].open := false;
  ring.item[k].cut := false;
  ring.item[k].target[0].ram := r;
  ring.item[k].target[0].index := i;
  ring.item[k].target[0].value := v;
  ring.item[k].target[0].commit := c;
  ring.count := ring.count + 1;
  issued := issued + 1;
  if op = NODE_WRITE | op = RECORD_WRITE then
    pending[r][i] := pending[r][i] + 1;
    view[r][i] := v;
  end;
end;

-- a node target opens a command or closes the open one
procedure send_target(r : ram_t; i : index_t; v : cell_t; c : boolean);
var k : 0..RING_DEPTH - 1; t : target_t;
begin
  if nothing_open() then
    send(NODE_WRITE, r, i, v, c);
    ring.item[ring.count - 1].open := true;
  else
    k := ring.count - 1;
    t := ring.item[k].count;
    ring.item[k].target[t].ram := r;
    ring.item[k].target[t].index := i;
    ring.item[k].target[t].value := v;
    ring.item[k].target[t].commit := c;
    ring.item[k].count := ring.item[k].count + 1;
    ring.item[k].open := false;
    issued := issued + 1;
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

function earlier_commit(s : seq_t) : boolean;
begin
  for q : ram_t do
    for k := 0 to COMMIT_DEPTH - 1 do
      if k < commits[q].count then
        if commits[q].item[k].seq < s then return true; end;
      end;
    end;
  end;
  return false;
end;

function commit_upto(s : seq_t) : boolean;
begin
  for q : ram_t do
    for k := 0 to COMMIT_DEPTH - 1 do
      if k < commits[q].count then
        if commits[q].item[k].seq <= s then return true; end;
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
var t : table_t; n : array [ram_t] of count_t;
begin
  t := memory;
  for q : ram_t do
    n[q] := 0;
  end;
  for p := DEPTH to 1 by -1 do
    if pipe[p].kind = TOKEN then
      for r : ram_t do
        if pipe[p].token.mask[r] then
          t[r][commits[r].item[n[r]].index] := commits[r].item[n[r]].value;
          n[r] := n[r] + 1;
        end;
      end;
    end;
  end;
  return t;
end;

procedure land(w : write_t; posted : boolean);
begin
  if pending[w.ram][w.index] = 0 then
    error "write landed with none outstanding";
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
-- before its last member has landed; it compares against the queue heads only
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

function fence_outstanding() : boolean;
begin
  for k := 0 to TOKEN_DEPTH - 1 do
    if k < tokens.count then
      if tokens.item[k].fence then return true; end;
    end;
  end;
  for p : pos_t do
    if pipe[p].kind = TOKEN then
      if pipe[p].token.fence then return true; end;
    end;
  end;
  return drained > 0;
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

procedure pop_commit(r : ram_t);
begin
  for k := 0 to COMMIT_DEPTH - 1 do
    if k + 1 < COMMIT_DEPTH then commits[r].item[k] := commits[r].item[k + 1]; end;
  end;
  undefine commits[r].item[COMMIT_DEPTH - 1];
  commits[r].count := commits[r].count - 1;
end;

procedure pop_ring();
begin
  for k := 0 to RING_DEPTH - 1 do
    if k + 1 < RING_DEPTH then ring.item[k] := ring.item[k + 1]; end;
  end;
  undefine ring.item[RING_DEPTH - 1];
  ring.count := ring.count - 1;
end;

procedure vacate(p : pos_t);
begin
  undefine pipe[p];
  pipe[p].kind := EMPTY;
end;

procedure push_completion(c : completion_t);
begin
  completions.item[completions.count] := c;
  completions.count := completions.count + 1;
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
  for k := 0 to TARGETS - 1 do
    if k < held.count then
      if held.item[k].seq < m then m := held.item[k].seq; end;
    end;
  end;
  for k := 0 to TOKEN_DEPTH - 1 do
    if k < tokens.count then
      if tokens.item[k].seq < m then m := tokens.item[k].seq; end;
    end;
  end;
  for p : pos_t do
    if pipe[p].kind = TOKEN then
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
  for k := 0 to TARGETS - 1 do
    if k < held.count then
      held.item[k].seq := held.item[k].seq - m;
    end;
  end;
  for k := 0 to TOKEN_DEPTH - 1 do
    if k < tokens.count then
      tokens.item[k].seq := tokens.item[k].seq - m;
    end;
  end;
  for p : pos_t do
    if pipe[p].kind = TOKEN then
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

-- commit groups

-- the open group is the token at the tail; it closes after a fence, before a
-- second commit to one of its RAMs and before a commit that waits for an
-- earlier posted write
function joins(fence : boolean; r : ram_t; s : seq_t) : boolean;
var t : 0..TOKEN_DEPTH - 1;
begin
  if tokens.count = 0 then return false; end;
  t := tokens.count - 1;
  if tokens.item[t].fence then return false; end;
  if !fence & tokens.item[t].mask[r] then return false; end;
  return !earlier_posted(s);
end;

procedure join(fence : boolean; r : ram_t; s : seq_t);
var t : 0..TOKEN_DEPTH - 1;
begin
  if !joins(fence, r, s) then
    t := tokens.count;
    undefine tokens.item[t];
    tokens.item[t].fence := false;
    for q : ram_t do
      tokens.item[t].mask[q] := false;
    end;
    tokens.count := tokens.count + 1;
  end;
  t := tokens.count - 1;
  cover "two commits joined one group"
    !fence & exists q : ram_t do tokens.item[t].mask[q] endexists;
  cover "a fence joined a group"
    fence & exists q : ram_t do tokens.item[t].mask[q] endexists;
  if fence then
    tokens.item[t].fence := true;
  else
    tokens.item[t].mask[r] := true;
  end;
  tokens.item[t].seq := s;
end;

procedure push_commit(w : write_t);
begin
  commits[w.ram].item[commits[w.ram].count] := w;
  commits[w.ram].count := commits[w.ram].count + 1;
  join(false, w.ram, w.seq);
end;

-- a command's commits go into force only once its last beat has arrived
function release_ok(last : write_t; last_commit : boolean) : boolean;
var need : array [ram_t] of 0..TARGETS; tokens_needed : 0..TARGETS;
begin
  for r : ram_t do
    need[r] := 0;
  end;
  for k := 0 to TARGETS - 1 do
    if k < held.count then
      need[held.item[k].ram] := need[held.item[k].ram] + 1;
    end;
  end;
  if last_commit then need[last.ram] := need[last.ram] + 1; end;
  tokens_needed := 0;
  for r : ram_t do
    if commits[r].count + need[r] > COMMIT_DEPTH then return false; end;
    tokens_needed := tokens_needed + need[r];
  end;
  return tokens.count + tokens_needed <= TOKEN_DEPTH;
end;

-- update engine

function decode_ok() : boolean;
var c : command_t; t : target_rec_t; w : write_t;
begin
  if ring.count = 0 | halted | error_wait | drained > 0 then return false; end;
  c := ring.item[0];
  if c.open then return false; end;
  if c.op = NODE_WRITE then
    if c.cut & beat = 1 then return true; end;
    t := c.target[beat];
    if !t.commit & queue[t.ram].count = QUEUE_DEPTH then return false; end;
    if beat + 1 < c.count then return true; end;
    w := new_write(t.ram, t.index, t.value);
    return release_ok(w, t.commit);
  elsif c.op = FLIP then
    -- a flip starts once the copy-back of the one before has landed
    return flip = FLIP_IDLE & queue[DISP].count = 0 & commits[SEL].count < COMMIT_DEPTH &
           tokens.count < TOKEN_DEPTH;
  elsif c.op = FENCE_CMD then
    return tokens.count < TOKEN_DEPTH;
  else
    return commits[c.target[0].ram].count < COMMIT_DEPTH & tokens.count < TOKEN_DEPTH;
  end;
end;

-- node commands take one step per target beat
rule "decode"
  decode_ok()
==>
var c : command_t; t : target_rec_t; old_bank : index_t; w : write_t;
begin
  c := ring.item[0];
  cover "a command executed while a fence drained"
    exists p : pos_t do pipe[p].kind = TOKEN & pipe[p].token.fence endexists;

  if c.op = NODE_WRITE & c.cut & beat = 1 then
    -- fetch error: the held commits are dropped and the ring halts
    cover "a command cut with its commit held" held.count > 0;
    cover "a command cut after a posted target" held.count = 0;
    undefine held;
    held.count := 0;
    beat := 0;
    pop_ring();
    halted := true;
    error_wait := true;
  elsif c.op = NODE_WRITE then
    t := c.target[beat];
    w := new_write(t.ram, t.index, t.value);
    next_seq := next_seq + 1;
    if t.commit then
      held.item[held.count] := w;
      held.count := held.count + 1;
    else
      push_queue(w);
    end;
    beat := beat + 1;
    if beat = c.count then
      for k := 0 to TARGETS - 1 do
        if k < held.count then push_commit(held.item[k]); end;
      end;
      undefine held;
      held.count := 0;
      beat := 0;
      pop_ring();
    end;
  elsif c.op = FLIP then
    -- entry into the inactive bank, toggle, and a copy-back that waits for
    -- the toggle; the other bucket's entry is copied along unchanged
    pop_ring();
    old_bank := memory[SEL][0].ptr;
    push_queue(new_write(c.target[0].ram, 1 - old_bank, c.target[0].value));
    next_seq := next_seq + 1;
    w := new_write(SEL, 0, cell(INVALID, 1 - old_bank));
    w.expect_disp := c.expect_disp;
    w.expect_other := c.expect_other;
    push_commit(w);
    next_seq := next_seq + 1;
    copy_write := new_write(c.target[0].ram, old_bank, c.target[0].value);
    next_seq := next_seq + 1;
    flip := FLIP_TOGGLE;
  elsif c.op = FENCE_CMD then
    pop_ring();
    join(true, SEL, next_seq);
    next_seq := next_seq + 1;
  else
    pop_ring();
    push_commit(new_write(c.target[0].ram, c.target[0].index, c.target[0].value));
    next_seq := next_seq + 1;
  end;
  renumber();
end;

-- every write before the fence has landed, every commit before it is in
-- force and every lookup admitted before its token has finished reading
procedure complete(p : pos_t);
begin
  assert !earlier_posted(pipe[p].token.seq) & !earlier_commit(pipe[p].token.seq)
    "completion before an earlier write landed";
  for q : pos_t do
    if q > p then
      assert pipe[q].kind != KEY "completion before the drain";
    end;
  end;
end;

rule "write held completion"
  drained > 0 & completions.count < COMPLETION_DEPTH
==>
begin
  drained := drained - 1;
  push_completion(FENCE_DONE);
end;

-- the error completion follows the completions of every earlier fence
rule "write error completion"
  error_wait & !fence_outstanding() & completions.count < COMPLETION_DEPTH
==>
begin
  error_wait := false;
  push_completion(ERROR_DONE);
end;

-- one clock; under full load a key is offered in every cycle
ruleset key : boolean do
rule "cycle"
  key | !full_load
==>
var admit : boolean; ready : boolean; head : token_t; w : write_t; t : table_t;
    used : array [ram_t] of boolean; land_queue : array [ram_t] of boolean; toggled : boolean;
    p : pos_t;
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
  for q := DEPTH to 2 by -1 do
    pipe[q] := pipe[q - 1];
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
    pipe[1].kind := TOKEN;
    pipe[1].token := head;
    pop_token();
  end;

  -- a RAM read by a key or written by a token this cycle
  for r : ram_t do
    p := stage_of(r);
    used[r] := pipe[p].kind = KEY;
    if pipe[p].kind = TOKEN then
      if pipe[p].token.mask[r] then used[r] := true; end;
    end;
  end;
  used[DISP] := used[DISP] | used[OTHER];

  -- tokens write the head of the commit queue of each RAM in their group,
  -- the oldest first
  for q := DEPTH to 1 by -1 do
    if pipe[q].kind = TOKEN then
      for r : ram_t do
        if pipe[q].token.mask[r] & stage_of(r) = q then
          if commits[r].count = 0 then
            error "token with no commit queued";
          end;
          w := commits[r].item[0];
          assert w.seq <= pipe[q].token.seq "token wrote a commit of a later group";
          pop_commit(r);
          land(w, false);
          pipe[q].token.mask[r] := false;
          if r = SEL then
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
      if !pipe[q].token.fence &
         (forall r : ram_t do !pipe[q].token.mask[r] endforall) then
        assert !commit_upto(pipe[q].token.seq) "group went into force in part";
        vacate(q);
      end;
    end;
  end;

  -- posted writes take idle slots
  for r : ram_t do
    land_queue[r] := false;
    if queue[r].count > 0 then
      if !used[queue[r].item[0].ram] then land_queue[r] := true; end;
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
  for q : pos_t do
    if pipe[q].kind = KEY then
      if last_read(pipe[q].path) = q then
        vacate(q);
      else
        if q >= POS_R then undefine pipe[q].path.slot; end;
        if q >= POS_M0 then undefine pipe[q].path.root; end;
      end;
    end;
  end;
  cover "an error completion waited for a fence" error_wait & fence_outstanding();
  if pipe[DEPTH].kind = TOKEN then
    if pipe[DEPTH].token.fence then
      complete(DEPTH);
      if completions.count < COMPLETION_DEPTH & drained = 0 then
        push_completion(FENCE_DONE);
      else
        drained := drained + 1;
      end;
    end;
    vacate(DEPTH);
  end;
  renumber();
end;
end;

-- software: commands that follow the rules of the specification

ruleset r : ram_t; i : index_t do
rule "post leaf"
  (r = L0 | r = L1) & life[r][i] = FREE & target_open()
==>
begin
  send_target(r, i, cell(LEAF, 0), false);
  life[r][i] := STAGED;
end;
end;

ruleset i : index_t; j : index_t do
rule "post node"
  life[L0][i] = FREE & linkable(L1, j) & target_open()
==>
begin
  send_target(L0, i, cell(NODE, j), false);
  life[L0][i] := STAGED;
  relink();
end;
end;

ruleset r : ram_t; i : index_t do
rule "commit leaf in place"
  (r = L0 | r = L1) & life[r][i] = LIVE & target_open() & view[r][i] != cell(LEAF, 0)
==>
begin
  send_target(r, i, cell(LEAF, 0), true);
  relink();
end;
end;

ruleset i : index_t; j : index_t do
rule "commit node in place"
  life[L0][i] = LIVE & linkable(L1, j) & target_open() & view[L0][i] != cell(NODE, j)
==>
begin
  send_target(L0, i, cell(NODE, j), true);
  relink();
end;
end;

rule "close node command"
  ring.count > 0 & ring.item[ring.count - 1].open
==>
begin
  ring.item[ring.count - 1].open := false;
end;

-- a command whose second beat fails to fetch; its first target is a posted
-- write that lands and leaves its word free, or an in-place commit that must
-- never go into force
ruleset r : ram_t; i : index_t; c : boolean do
rule "cut node command"
  (r = L0 | r = L1) & ring_open() &
  ((c & life[r][i] = LIVE) | (!c & life[r][i] = FREE))
==>
var k : 0..RING_DEPTH - 1;
begin
  k := ring.count;
  undefine ring.item[k];
  ring.item[k].op := NODE_WRITE;
  ring.item[k].count := 2;
  ring.item[k].open := false;
  ring.item[k].cut := true;
  ring.item[k].target[0].ram := r;
  ring.item[k].target[0].index := i;
  ring.item[k].target[0].value := cell(LEAF, 0);
  ring.item[k].target[0].commit := c;
  ring.count := ring.count + 1;
  issued := issued + 1;
  if !c then
    pending[r][i] := pending[r][i] + 1;
    view[r][i] := cell(LEAF, 0);
  end;
  halt_expected := true;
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

-- completions come in ring order; software restarts the ring after an error
rule "take completion"
  completions.count > 0
==>
var c : completion_t;
begin
  c := completions.item[0];
  for k := 0 to COMPLETION_DEPTH - 1 do
    if k + 1 < COMPLETION_DEPTH then completions.item[k] := completions.item[k + 1]; end;
  end;
  undefine completions.item[COMPLETION_DEPTH - 1];
  completions.count := completions.count - 1;

  if c = ERROR_DONE then
    if !halt_expected | fences_open > 0 then
      error "error completion out of ring order";
    end;
    halt_expected := false;
    halted := false;
  else
    if fences_open = 0 then
      error "completion with no fence open";
    end;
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
  halt_expected := false;
  undefine ring;
  ring.count := 0;
  undefine completions;
  completions.count := 0;
  issued := 0;

  next_seq := 0;
  beat := 0;
  undefine held;
  held.count := 0;
  undefine tokens;
  tokens.count := 0;
  flip := FLIP_IDLE;
  undefine copy_write;
  drained := 0;
  error_wait := false;
  halted := false;

  for p : pos_t do
    vacate(p);
  end;
  admitted := 0;
  full_load := load;
end;

function quiet() : boolean;
begin
  return ring.count = 0 & tokens.count = 0 & flip = FLIP_IDLE & completions.count = 0 &
         drained = 0 & fences_open = 0 & !error_wait & !halted & !halt_expected &
         (forall r : ram_t do queue[r].count = 0 & commits[r].count = 0 endforall) &
         (forall p : pos_t do pipe[p].kind != TOKEN endforall);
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
