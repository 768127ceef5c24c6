-- SIZES
const
  WAYS: 2;
  REGIONS: 3;         -- all in the one modelled set
  GRANULES: 1;        -- per region
  WRITE_HISTORY: 2;   -- earlier P3 writes merged at P2 besides the one at P3
  UPDATES_MAX: 1;     -- state updates waiting at the arbiter

-- TYPES
type
  way_t: 0..WAYS-1;
  region_t: scalarset(REGIONS);
  granule_t: 0..GRANULES-1;
  count_t: 0..GRANULES;
  history_t: 0..WRITE_HISTORY;     -- entry 0 is unused when WRITE_HISTORY is 0
  gstate_t: enum { GS_I, GS_U };

  way_row_t: record
    valid: boolean;
    tag: region_t;
    state: array[granule_t] of gstate_t;
  end;
  row_t: array[way_t] of way_row_t;
  mask_t: array[way_t] of boolean;

  op_kind_t: enum {
    OP_NONE,
    OP_LOOKUP,       -- snoop lookup, read only
    OP_FILL,         -- completion update, allocates on a miss
    OP_LOWER,        -- snoop or recall outcome, granule to I, recall outcome claims U
    OP_RELEASE,      -- claim released when its writeback has gone
    OP_CHECK,        -- writeback check, claims a U granule
    OP_RECALL_END,   -- recall engine frees an entry with every granule answered
    OP_SCRUB         -- scrub reads and rewrites the row
  };

  op_t: record
    kind: op_kind_t;
    region: region_t;
    granule: granule_t;
  end;

  recall_entry_t: record
    valid: boolean;
    region: region_t;
    state: array[granule_t] of gstate_t;
  end;

-- STATE
var
  ram: row_t;                     -- directory row of the set, written at the end of P3
  plru: way_t;                    -- way to take on a count tie
  recall: recall_entry_t;         -- recall engine slot of this slice
  claim: array[region_t] of boolean;      -- claims on granule 0 of each region

  p1_op: op_t;
  p1_row: row_t;                  -- raw RAM data
  p2_op: op_t;
  p2_row: row_t;
  p3_op: op_t;

  -- rows written by earlier P3 operations, newest first
  history_mask: array[history_t] of mask_t;
  history_row: array[history_t] of row_t;

  updates: 0..UPDATES_MAX;        -- updates waiting at the arbiter

  -- what P3 writes to the flop tables in this cycle
  recall_written: boolean;
  claim_written: array[region_t] of boolean;

-- ROW HELPERS
function count_of(w: way_row_t): count_t;
var n: count_t;
begin
  n := 0;
  if w.valid then
    for k: granule_t do if w.state[k] != GS_I then n := n + 1; endif; endfor;
  endif;
  return n;
end;

-- Minimum present-granule count, an invalid way counting 0, pseudo-LRU on a tie.
function victim_of(row: row_t; lru: way_t): way_t;
var best: way_t;
begin
  best := lru;
  for w: way_t do
    if count_of(row[w]) < count_of(row[best]) then best := w; endif;
  endfor;
  return best;
end;

function hit_way(row: row_t; r: region_t): way_t;
begin
  for w: way_t do
    if row[w].valid & row[w].tag = r then return w; endif;
  endfor;
  error "no hit way";
end;

function hits(row: row_t; r: region_t): boolean;
begin
  return exists w: way_t do row[w].valid & row[w].tag = r endexists;
end;

function same_row(a: row_t; b: row_t): boolean;
begin
  for w: way_t do
    if a[w].valid != b[w].valid then return false; endif;
    if a[w].valid then
      if a[w].tag != b[w].tag then return false; endif;
      for k: granule_t do
        if a[w].state[k] != b[w].state[k] then return false; endif;
      endfor;
    endif;
  endfor;
  return true;
end;

procedure clear_way(var w: way_row_t);
begin
  w.valid := false;
  undefine w.tag;
  undefine w.state;
end;

-- P3: DECISION AND STATE UPDATE
-- Applies the operation at P3 and returns the ways it writes.
procedure execute_p3(var written: mask_t);
var v: way_t;
var h: way_t;
begin
  for w: way_t do written[w] := false; endfor;
  recall_written := false;
  for r: region_t do claim_written[r] := false; endfor;

  switch p3_op.kind
  case OP_NONE, OP_LOOKUP:

  case OP_FILL:
    if recall.valid & recall.region = p3_op.region then
      -- region under recall, the update replays
      updates := updates + 1;
    elsif hits(ram, p3_op.region) then
      h := hit_way(ram, p3_op.region);
      ram[h].state[p3_op.granule] := GS_U;
      written[h] := true;
      plru := (h = 0) ? 1 : 0;
    else
      v := victim_of(ram, plru);
      if ram[v].valid & recall.valid then
        -- no recall slot, the update replays
        updates := updates + 1;
      else
        if ram[v].valid then
          recall.valid := true;
          recall.region := ram[v].tag;
          recall.state := ram[v].state;
          recall_written := true;
        endif;
        ram[v].valid := true;
        ram[v].tag := p3_op.region;
        for k: granule_t do ram[v].state[k] := GS_I; endfor;
        ram[v].state[p3_op.granule] := GS_U;
        written[v] := true;
        plru := (v = 0) ? 1 : 0;
      endif;
    endif;

  case OP_LOWER:
    if hits(ram, p3_op.region) then
      h := hit_way(ram, p3_op.region);
      ram[h].state[p3_op.granule] := GS_I;
      if count_of(ram[h]) = 0 then clear_way(ram[h]); endif;
      written[h] := true;
    elsif recall.valid & recall.region = p3_op.region then
      if recall.state[p3_op.granule] = GS_U & p3_op.granule = 0 then
        claim[p3_op.region] := true;
        claim_written[p3_op.region] := true;
      endif;
      recall.state[p3_op.granule] := GS_I;
      recall_written := true;
    endif;

  case OP_CHECK:
    if hits(ram, p3_op.region) & !(p3_op.granule = 0 & claim[p3_op.region]) then
      h := hit_way(ram, p3_op.region);
      if ram[h].state[p3_op.granule] = GS_U then
        ram[h].state[p3_op.granule] := GS_I;
        if count_of(ram[h]) = 0 then clear_way(ram[h]); endif;
        if p3_op.granule = 0 then
          claim[p3_op.region] := true;
          claim_written[p3_op.region] := true;
        endif;
        written[h] := true;
      endif;
    endif;

  case OP_RELEASE:
    claim[p3_op.region] := false;
    claim_written[p3_op.region] := true;

  case OP_RECALL_END:
    if recall.valid & forall k: granule_t do recall.state[k] = GS_I endforall then
      recall.valid := false;
      undefine recall.region;
      undefine recall.state;
      recall_written := true;
    endif;

  case OP_SCRUB:
    for w: way_t do written[w] := true; endfor;
  endswitch;
end;

-- P2: BYPASS MERGE
-- The way written at P3 in this cycle replaces the raw data. Older writes
-- that the RAM read did not see come from the write history.
procedure merge(var row: row_t; written: mask_t);
begin
  for i: history_t do
    if i >= 1 & i <= WRITE_HISTORY then
      -- oldest first, so newer writes win
      for w: way_t do
        if history_mask[WRITE_HISTORY + 1 - i][w] then row[w] := history_row[WRITE_HISTORY + 1 - i][w]; endif;
      endfor;
    endif;
  endfor;
  for w: way_t do
    if written[w] then row[w] := ram[w]; endif;
  endfor;
end;

function updates_in_flight(): 0..3;
var n: 0..3;
begin
  n := 0;
  if p1_op.kind = OP_FILL | p1_op.kind = OP_LOWER then n := n + 1; endif;
  if p2_op.kind = OP_FILL | p2_op.kind = OP_LOWER then n := n + 1; endif;
  if p3_op.kind = OP_FILL | p3_op.kind = OP_LOWER then n := n + 1; endif;
  return n;
end;

-- START
startstate "reset"
  for w: way_t do clear_way(ram[w]); endfor;
  plru := 0;
  recall.valid := false;
  undefine recall.region;
  undefine recall.state;
  for r: region_t do claim[r] := false; claim_written[r] := false; endfor;
  recall_written := false;
  p1_op.kind := OP_NONE; undefine p1_op.region; undefine p1_op.granule; undefine p1_row;
  p2_op.kind := OP_NONE; undefine p2_op.region; undefine p2_op.granule; undefine p2_row;
  p3_op.kind := OP_NONE; undefine p3_op.region; undefine p3_op.granule;
  for i: history_t do
    for w: way_t do history_mask[i][w] := false; endfor;
    undefine history_row[i];
  endfor;
  updates := 0;
endstartstate;

-- CLOCK
-- One rule firing is one cycle. P0 may issue any operation of any source, so
-- every order the arbiter can produce is covered. An update can also arrive.
-- Lookups and idle cycles are left out because they write nothing, and an
-- operation that finds nothing to change stands in for them.
ruleset kind: op_kind_t; r: region_t; k: granule_t; arrive: boolean do
rule "cycle"
  kind != OP_NONE & kind != OP_LOOKUP
  & ((kind = OP_NONE | kind = OP_RECALL_END | kind = OP_SCRUB | kind = OP_RELEASE | kind = OP_LOOKUP | kind = OP_CHECK) -> k = 0)
  & ((kind = OP_FILL | kind = OP_LOWER) -> updates > 0)
  & (arrive -> updates + updates_in_flight() < UPDATES_MAX)
==>
var written: mask_t;
var view: row_t;
var old_ram: row_t;
var old_recall: recall_entry_t;
var old_claim: boolean;
var view_recall: recall_entry_t;
var view_claim: boolean;
begin
  old_ram := ram;
  old_recall := recall;
  if p2_op.kind != OP_NONE & p2_op.kind != OP_RECALL_END & p2_op.kind != OP_SCRUB then
    old_claim := claim[p2_op.region];
  endif;

  -- P3
  execute_p3(written);

  -- P2: what is registered for P3 must equal the state P3 will see
  if p2_op.kind != OP_NONE & p2_op.kind != OP_RELEASE & p2_op.kind != OP_RECALL_END then
    view := p2_row;
    merge(view, written);
    if !same_row(view, ram) then error "P3 sees a stale directory row"; endif;
    if victim_of(view, plru) != victim_of(ram, plru) then error "P3 applies a stale victim"; endif;
  endif;

  if p2_op.kind != OP_NONE then

    -- flop tables: CAM of the stored value, bypass of what P3 writes now
    view_recall := old_recall;
    if recall_written then view_recall := recall; endif;
    if view_recall.valid != recall.valid then error "P3 sees a stale recall entry"; endif;
    if recall.valid then
      if view_recall.region != recall.region then error "P3 sees a stale recall entry"; endif;
      for g: granule_t do
        if view_recall.state[g] != recall.state[g] then error "P3 sees a stale recall entry"; endif;
      endfor;
    endif;
    if p2_op.kind != OP_RECALL_END & p2_op.kind != OP_SCRUB then
      view_claim := old_claim;
      if claim_written[p2_op.region] then view_claim := claim[p2_op.region]; endif;
      if view_claim != claim[p2_op.region] then error "P3 sees a stale claim"; endif;
    endif;
  endif;

  -- write history, newest first
  for i: history_t do
    if i >= 1 & i < WRITE_HISTORY then
      history_mask[WRITE_HISTORY + 1 - i] := history_mask[WRITE_HISTORY - i];
      history_row[WRITE_HISTORY + 1 - i] := history_row[WRITE_HISTORY - i];
    endif;
  endfor;
  if WRITE_HISTORY > 0 then
    history_mask[1] := written;
    undefine history_row[1];
    for w: way_t do
      if written[w] then history_row[1][w] := ram[w]; endif;
    endfor;
  endif;

  -- advance
  p3_op := p2_op;
  p2_op := p1_op;
  p2_row := p1_row;
  p1_op.kind := kind;
  if kind = OP_NONE then
    undefine p1_op.region;
    undefine p1_op.granule;
    undefine p1_row;
  elsif kind = OP_RECALL_END | kind = OP_SCRUB then
    undefine p1_op.region;
    p1_op.granule := k;
    if kind = OP_SCRUB then p1_row := old_ram; else undefine p1_row; endif;
  elsif kind = OP_RELEASE then
    -- reads no row
    p1_op.region := r;
    p1_op.granule := k;
    undefine p1_row;
  else
    p1_op.region := r;
    p1_op.granule := k;
    -- the RAM read is registered at the end of P0 and returns the row as it was
    -- before the P3 write of the same edge
    p1_row := old_ram;
  endif;
  if kind = OP_FILL | kind = OP_LOWER then updates := updates - 1; endif;
  if arrive then updates := updates + 1; endif;

  -- the bypass flags live for one cycle only
  recall_written := false;
  for q: region_t do claim_written[q] := false; endfor;
endrule;
endruleset;

invariant "update slots are never exceeded"
  updates + updates_in_flight() <= UPDATES_MAX;
