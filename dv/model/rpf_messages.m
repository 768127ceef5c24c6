-- SIZES
const
  GRANULES: 2;        -- one region, granule g is owned by slice g
  CPUS: 1;
  CHAIN_MAX: 4;
  QUEUE_MAX: 2;       -- atomics queued at the atomic unit
  LOSS_LIMIT: 2;      -- consecutive losses before far mode
  FULL_GRANULE: 0;      -- granule 1 is only read shared and evicted by its slice
  EVICT_TO_HOME: false; -- configuration bit, clean evictions sent to the home
  ATOMICS: true;        -- slices send system atomics to granule 0
  RETRY: false;         -- the home may answer Retry
  SECOND_GRANULE: false; -- slice 1 and the CPU use granule 1
  FILL_HOLDS_SNOOP: true; -- a snoop waits while its granule has a response the slice has not accepted

-- TYPES
type
  granule_t: 0..GRANULES-1;
  cpu_t: 0..CPUS-1;
  value_t: 0..1;
  chain_index_t: 0..CHAIN_MAX-1;
  chain_len_t: 0..CHAIN_MAX;

  gstate_t: enum { GS_I, GS_S, GS_U };
  cstate_t: enum { CS_I, CS_S, CS_M };

  sreq_op_t: enum { SREQ_NONE, SREQ_READ_SHARED, SREQ_READ_UNIQUE, SREQ_CLEAN_UNIQUE, SREQ_WRITEBACK, SREQ_EVICT };
  srsp_op_t: enum { SRSP_NONE, SRSP_DATA, SRSP_COMP, SRSP_WB_COMP };
  snoop_op_t: enum { SNP_NONE, SNP_SHARED, SNP_UNIQUE, SNP_RECALL };
  freq_op_t: enum { FREQ_NONE, FREQ_READ_SHARED, FREQ_READ_UNIQUE, FREQ_CLEAN_UNIQUE, FREQ_WRITEBACK, FREQ_EVICT, FREQ_ATOMIC };
  frsp_op_t: enum { FRSP_NONE, FRSP_COMP_DATA, FRSP_COMP, FRSP_COMP_FAILED, FRSP_DBID_RESP, FRSP_RETRY_ACK, FRSP_PCRD_GRANT };
  ftx_op_t: enum { FTX_NONE, FTX_COMP_ACK, FTX_WRITE_DATA };

  entry_kind_t: enum {
    EK_READ_SHARED, EK_READ_UNIQUE, EK_CLEAN_UNIQUE, EK_WRITEBACK, EK_EVICT,
    EK_ACQUIRE, EK_LINE_WRITEBACK, EK_FAR_ATOMIC, EK_CLAIMED_WRITEBACK
  };
  entry_phase_t: enum {
    EP_WAIT,      -- chained, check not yet made
    EP_HOLD,      -- checked, waits for a granule recall
    EP_SEND,      -- checked, request not yet on TXREQ
    EP_SENT,      -- request at the home
    EP_RETRY,     -- held under Retry
    EP_FILL,      -- completion received, update pending
    EP_EXECUTE,   -- acquisition filled, head atomic not yet run
    EP_ACK,       -- CompAck to send
    EP_DATA       -- DBIDResp received, write data to send
  };

  recall_t: enum { RC_NONE, RC_PENDING, RC_SENT, RC_DONE };
  line_t: enum { LINE_NONE, LINE_ACQUIRE, LINE_HELD, LINE_WRITEBACK };
  home_phase_t: enum { HOME_IDLE, HOME_WAIT_ACK, HOME_WAIT_DATA, HOME_WAIT_SNOOP };
  home_user_t: enum { HU_CPU_READ, HU_CPU_WRITE, HU_FAR_ATOMIC };

  slice_t: record
    state: gstate_t;
    dirty: boolean;
    value: value_t;
    pending: sreq_op_t;
    wb_full: boolean;     -- writeback buffer still holds the dirty data
    wb_value: value_t;
  end;

  entry_t: record
    kind: entry_kind_t;
    phase: entry_phase_t;
    lost: boolean;        -- upgrade only
    no_retry: boolean;
    taken: boolean;       -- writebacks only, data taken by a snoop
    granted: gstate_t;
    value: value_t;
  end;

  snoop_rsp_t: record
    valid: boolean;
    kept: gstate_t;
    dirty: boolean;
    value: value_t;
  end;

-- STATE
var
  -- slices and their port
  slice: array[granule_t] of slice_t;
  sreq: array[granule_t] of record op: sreq_op_t; value: value_t; end;
  -- a response handed to the slice port and not yet accepted, kept apart from its entry
  srsp: array[granule_t] of record op: srsp_op_t; state: gstate_t; value: value_t; end;
  ssnp: array[granule_t] of snoop_op_t;
  ssnp_rsp: array[granule_t] of snoop_rsp_t;

  -- agent
  evict_to_home: boolean;
  region_valid: boolean;
  region_recall: boolean;
  dir: array[granule_t] of gstate_t;
  recall: array[granule_t] of recall_t;
  chain: array[granule_t] of array[chain_index_t] of entry_t;
  chain_len: array[granule_t] of chain_len_t;
  snoop_forwarded: array[granule_t] of boolean;

  -- atomic unit, one line for FULL_GRANULE
  queue: 0..QUEUE_MAX;
  line: line_t;
  line_value: value_t;
  losses: 0..LOSS_LIMIT;
  far_mode: boolean;

  -- fabric, one slot per granule and channel
  txreq: array[granule_t] of record op: freq_op_t; allow_retry: boolean; end;
  rxrsp: array[granule_t] of record op: frsp_op_t; state: gstate_t; value: value_t; end;
  txdat: array[granule_t] of record op: ftx_op_t; valid: boolean; value: value_t; end;
  rxsnp: array[granule_t] of snoop_op_t;
  txsnp_rsp: array[granule_t] of snoop_rsp_t;

  -- home and CPU caches
  home: array[granule_t] of record
    memory: value_t;
    agent: gstate_t;      -- agent state as the home sees it
    phase: home_phase_t;
    user: home_user_t;
    requester: cpu_t;
    grant_owed: boolean;
  end;
  cpu: array[cpu_t] of array[granule_t] of record state: cstate_t; value: value_t; end;

  -- no new work once set, so every transaction must be able to finish
  draining: boolean;

  -- reference
  latest: array[granule_t] of value_t;
  gpu_dirty: array[granule_t] of boolean;

-- CHAIN HELPERS
function claimed_writeback(g: granule_t): boolean;
begin
  -- a writeback that owns the granule's data and has not had DBIDResp
  for i: chain_index_t do
    if i < chain_len[g] then
      if (chain[g][i].kind = EK_WRITEBACK | chain[g][i].kind = EK_LINE_WRITEBACK | chain[g][i].kind = EK_CLAIMED_WRITEBACK)
         & (chain[g][i].phase = EP_SEND | chain[g][i].phase = EP_SENT | chain[g][i].phase = EP_RETRY)
         & !chain[g][i].taken then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

procedure take_claimed_data(g: granule_t; var value: value_t);
var found: boolean;
begin
  found := false;
  for i: chain_index_t do
    if !found & i < chain_len[g] then
      if (chain[g][i].kind = EK_WRITEBACK | chain[g][i].kind = EK_LINE_WRITEBACK | chain[g][i].kind = EK_CLAIMED_WRITEBACK)
         & (chain[g][i].phase = EP_SEND | chain[g][i].phase = EP_SENT | chain[g][i].phase = EP_RETRY)
         & !chain[g][i].taken then
        chain[g][i].taken := true;
        value := chain[g][i].value;
        found := true;
      endif;
    endif;
  endfor;
  if !found then error "no claimed writeback to take data from"; endif;
end;

procedure append(g: granule_t; kind: entry_kind_t; value: value_t);
begin
  if chain_len[g] = CHAIN_MAX then error "granule chain overflow"; endif;
  undefine chain[g][chain_len[g]];
  chain[g][chain_len[g]].kind := kind;
  chain[g][chain_len[g]].phase := EP_WAIT;
  chain[g][chain_len[g]].no_retry := false;
  if kind = EK_CLEAN_UNIQUE then chain[g][chain_len[g]].lost := false; endif;
  if kind = EK_WRITEBACK then
    chain[g][chain_len[g]].taken := false;
    chain[g][chain_len[g]].value := value;
  endif;
  chain_len[g] := chain_len[g] + 1;
end;

-- A claim enters the chain behind every entry that has passed its check and
-- ahead of every entry that has not, so those are checked after it.
procedure push_claim(g: granule_t; kind: entry_kind_t; value: value_t);
var at: chain_len_t;
begin
  if chain_len[g] = CHAIN_MAX then error "granule chain overflow"; endif;
  at := chain_len[g];
  for i: chain_index_t do
    if i < chain_len[g] & at = chain_len[g] then
      if chain[g][i].phase = EP_WAIT | chain[g][i].phase = EP_HOLD then at := i; endif;
    endif;
  endfor;
  for k: chain_index_t do
    if k < CHAIN_MAX-1 then
      if CHAIN_MAX-1-k <= chain_len[g] & CHAIN_MAX-1-k > at then
        chain[g][CHAIN_MAX-1-k] := chain[g][CHAIN_MAX-2-k];
      endif;
    endif;
  endfor;
  undefine chain[g][at];
  chain[g][at].kind := kind;
  chain[g][at].phase := EP_SEND;
  chain[g][at].no_retry := false;
  chain[g][at].taken := false;
  chain[g][at].value := value;
  chain_len[g] := chain_len[g] + 1;
end;

procedure pop_head(g: granule_t);
begin
  for i: chain_index_t do
    if i < CHAIN_MAX-1 then
      if i+1 < chain_len[g] then chain[g][i] := chain[g][i+1]; endif;
    endif;
  endfor;
  undefine chain[g][chain_len[g]-1];
  chain_len[g] := chain_len[g] - 1;
end;

-- DIRECTORY HELPERS
procedure release_region();
begin
  if region_valid & !region_recall & forall h: granule_t do dir[h] = GS_I endforall then
    region_valid := false;
  endif;
end;

procedure mark_upgrade_lost(g: granule_t);
begin
  for i: chain_index_t do
    if i < chain_len[g] then
      if chain[g][i].kind = EK_CLEAN_UNIQUE
         & (chain[g][i].phase = EP_WAIT | chain[g][i].phase = EP_SEND | chain[g][i].phase = EP_RETRY
            | chain[g][i].phase = EP_SENT) then
        chain[g][i].lost := true;
      endif;
    endif;
  endfor;
end;

function upgrade_at_home(g: granule_t): boolean;
begin
  for i: chain_index_t do
    if i < chain_len[g] then
      if chain[g][i].kind = EK_CLEAN_UNIQUE & !chain[g][i].lost
         & (chain[g][i].phase = EP_SENT | chain[g][i].phase = EP_FILL) then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

function recall_open(g: granule_t): boolean;
begin
  return recall[g] = RC_PENDING | recall[g] = RC_SENT;
end;

-- a snoop lookup now would send the snoop to the slice
function snoop_forwards(g: granule_t): boolean;
begin
  return !claimed_writeback(g) & !(g = FULL_GRANULE & line = LINE_HELD) & dir[g] != GS_I;
end;

procedure end_granule_recall(g: granule_t);
begin
  if region_recall then recall[g] := RC_DONE; else recall[g] := RC_NONE; endif;
end;

-- HOME HELPERS
procedure home_finish_cpu(g: granule_t; c: cpu_t; write: boolean);
begin
  for o: cpu_t do
    if o != c & cpu[o][g].state = CS_M then
      home[g].memory := cpu[o][g].value;
      cpu[o][g].state := CS_S;
    endif;
    if o != c & write then
      cpu[o][g].state := CS_I;
      undefine cpu[o][g].value;
    endif;
  endfor;
  if home[g].memory != latest[g] then error "CPU load does not see the latest store"; endif;
  if write then cpu[c][g].state := CS_M; else cpu[c][g].state := CS_S; endif;
  cpu[c][g].value := home[g].memory;
  home[g].phase := HOME_IDLE;
  undefine home[g].user;
  undefine home[g].requester;
end;

procedure home_clear_cpus(g: granule_t);
begin
  for o: cpu_t do
    if cpu[o][g].state = CS_M then home[g].memory := cpu[o][g].value; endif;
    cpu[o][g].state := CS_I;
    undefine cpu[o][g].value;
  endfor;
end;

procedure home_far_atomic(g: granule_t);
begin
  home_clear_cpus(g);
  if home[g].memory != latest[g] then error "far atomic does not see the latest store"; endif;
  home[g].memory := 1 - home[g].memory;
  latest[g] := home[g].memory;
  rxrsp[g].op := FRSP_COMP;
  home[g].phase := HOME_IDLE;
  undefine home[g].user;
end;

procedure home_take_dirty(g: granule_t; value: value_t);
begin
  if !gpu_dirty[g] then error "dirty data left the GPU twice"; endif;
  if value != latest[g] then error "dirty data from the GPU is stale"; endif;
  gpu_dirty[g] := false;
  home[g].memory := value;
end;

-- START
startstate "reset"
  evict_to_home := EVICT_TO_HOME;
  for g: granule_t do
    slice[g].state := GS_I;
    slice[g].dirty := false;
    undefine slice[g].value;
    slice[g].pending := SREQ_NONE;
    slice[g].wb_full := false;
    undefine slice[g].wb_value;
    sreq[g].op := SREQ_NONE; undefine sreq[g].value;
    srsp[g].op := SRSP_NONE; undefine srsp[g].state; undefine srsp[g].value;
    ssnp[g] := SNP_NONE;
    ssnp_rsp[g].valid := false; undefine ssnp_rsp[g].kept; undefine ssnp_rsp[g].dirty; undefine ssnp_rsp[g].value;

    dir[g] := GS_I;
    recall[g] := RC_NONE;
    undefine chain[g];
    chain_len[g] := 0;
    snoop_forwarded[g] := false;

    txreq[g].op := FREQ_NONE; undefine txreq[g].allow_retry;
    rxrsp[g].op := FRSP_NONE; undefine rxrsp[g].state; undefine rxrsp[g].value;
    txdat[g].op := FTX_NONE; undefine txdat[g].valid; undefine txdat[g].value;
    rxsnp[g] := SNP_NONE;
    txsnp_rsp[g].valid := false; undefine txsnp_rsp[g].kept; undefine txsnp_rsp[g].dirty; undefine txsnp_rsp[g].value;

    home[g].memory := 0;
    home[g].agent := GS_I;
    home[g].phase := HOME_IDLE;
    undefine home[g].user;
    undefine home[g].requester;
    home[g].grant_owed := false;
    for c: cpu_t do cpu[c][g].state := CS_I; undefine cpu[c][g].value; endfor;

    latest[g] := 0;
    gpu_dirty[g] := false;
  endfor;
  draining := false;
  region_valid := false;
  region_recall := false;
  queue := 0;
  line := LINE_NONE;
  undefine line_value;
  losses := 0;
  far_mode := false;
endstartstate;

ruleset g: granule_t do

-- SLICE
rule "slice read"
  !draining & (SECOND_GRANULE | g = FULL_GRANULE) & slice[g].state = GS_I & slice[g].pending = SREQ_NONE & sreq[g].op = SREQ_NONE & !slice[g].wb_full
==>
  slice[g].pending := SREQ_READ_SHARED;
  sreq[g].op := SREQ_READ_SHARED;
endrule;

rule "slice read unique"
  !draining & g = FULL_GRANULE & slice[g].state = GS_I & slice[g].pending = SREQ_NONE & sreq[g].op = SREQ_NONE & !slice[g].wb_full
==>
  slice[g].pending := SREQ_READ_UNIQUE;
  sreq[g].op := SREQ_READ_UNIQUE;
endrule;

rule "slice upgrade"
  !draining & g = FULL_GRANULE & slice[g].state = GS_S & slice[g].pending = SREQ_NONE & sreq[g].op = SREQ_NONE
==>
  slice[g].pending := SREQ_CLEAN_UNIQUE;
  sreq[g].op := SREQ_CLEAN_UNIQUE;
endrule;

rule "slice clean eviction"
  !draining & (SECOND_GRANULE | g = FULL_GRANULE) & slice[g].state != GS_I & !slice[g].dirty & slice[g].pending = SREQ_NONE & sreq[g].op = SREQ_NONE
==>
  slice[g].state := GS_I;
  undefine slice[g].value;
  slice[g].pending := SREQ_EVICT;
  sreq[g].op := SREQ_EVICT;
endrule;

rule "slice writeback"
  !draining & slice[g].state = GS_U & slice[g].dirty & slice[g].pending = SREQ_NONE & sreq[g].op = SREQ_NONE
==>
  slice[g].wb_full := true;
  slice[g].wb_value := slice[g].value;
  sreq[g].op := SREQ_WRITEBACK;
  sreq[g].value := slice[g].value;
  slice[g].state := GS_I;
  slice[g].dirty := false;
  undefine slice[g].value;
  slice[g].pending := SREQ_WRITEBACK;
endrule;

rule "slice store"
  !draining & g = FULL_GRANULE & slice[g].state = GS_U & slice[g].pending = SREQ_NONE
==>
  slice[g].value := 1 - slice[g].value;
  slice[g].dirty := true;
  latest[g] := slice[g].value;
  gpu_dirty[g] := true;
endrule;

rule "slice accepts response"
  srsp[g].op != SRSP_NONE
==>
  switch srsp[g].op
  case SRSP_DATA:
    if !(slice[g].pending = SREQ_READ_SHARED | slice[g].pending = SREQ_READ_UNIQUE | slice[g].pending = SREQ_CLEAN_UNIQUE) then
      error "fill data with no read outstanding";
    endif;
    if srsp[g].value != latest[g] then error "GPU load does not see the latest store"; endif;
    slice[g].state := srsp[g].state;
    slice[g].value := srsp[g].value;
    slice[g].dirty := false;
  case SRSP_COMP:
    if slice[g].pending = SREQ_CLEAN_UNIQUE then
      if slice[g].state != GS_S then error "upgrade granted without data to a slice that lost its copy"; endif;
      slice[g].state := GS_U;
    elsif slice[g].pending != SREQ_EVICT then
      error "Comp with no upgrade or eviction outstanding";
    endif;
  case SRSP_WB_COMP:
    if slice[g].pending != SREQ_WRITEBACK then error "writeback completion with no writeback outstanding"; endif;
    slice[g].wb_full := false;
    undefine slice[g].wb_value;
  endswitch;
  slice[g].pending := SREQ_NONE;
  srsp[g].op := SRSP_NONE;
  undefine srsp[g].state;
  undefine srsp[g].value;
endrule;

-- A line in the writeback buffer is answered as still held, with its data
-- once. The slice keeps I for every snoop to it.
rule "slice answers snoop"
  ssnp[g] != SNP_NONE & !ssnp_rsp[g].valid
==>
  ssnp_rsp[g].valid := true;
  ssnp_rsp[g].dirty := false;
  if slice[g].state = GS_U then
    if slice[g].dirty then
      ssnp_rsp[g].dirty := true;
      ssnp_rsp[g].value := slice[g].value;
    endif;
    if ssnp[g] = SNP_SHARED then
      slice[g].state := GS_S;
      slice[g].dirty := false;
      ssnp_rsp[g].kept := GS_S;
    else
      slice[g].state := GS_I;
      slice[g].dirty := false;
      undefine slice[g].value;
      ssnp_rsp[g].kept := GS_I;
    endif;
  elsif slice[g].state = GS_S then
    if ssnp[g] = SNP_SHARED then
      ssnp_rsp[g].kept := GS_S;
    else
      slice[g].state := GS_I;
      undefine slice[g].value;
      ssnp_rsp[g].kept := GS_I;
    endif;
  else
    ssnp_rsp[g].kept := GS_I;
    if slice[g].wb_full then
      ssnp_rsp[g].dirty := true;
      ssnp_rsp[g].value := slice[g].wb_value;
      slice[g].wb_full := false;
      undefine slice[g].wb_value;
    endif;
  endif;
  ssnp[g] := SNP_NONE;
endrule;

-- AGENT: ADMISSION AND CHECK
rule "admit slice request"
  sreq[g].op != SREQ_NONE
==>
  switch sreq[g].op
  case SREQ_READ_SHARED: append(g, EK_READ_SHARED, 0);
  case SREQ_READ_UNIQUE: append(g, EK_READ_UNIQUE, 0);
  case SREQ_CLEAN_UNIQUE: append(g, EK_CLEAN_UNIQUE, 0);
  case SREQ_WRITEBACK: append(g, EK_WRITEBACK, sreq[g].value);
  case SREQ_EVICT: append(g, EK_EVICT, 0);
  endswitch;
  sreq[g].op := SREQ_NONE;
  undefine sreq[g].value;
endrule;

rule "check at chain head"
  chain_len[g] > 0 & chain[g][0].phase = EP_WAIT
==>
  switch chain[g][0].kind
  case EK_READ_SHARED, EK_READ_UNIQUE:
    if recall[g] = RC_SENT then
      chain[g][0].phase := EP_HOLD;
    elsif g = FULL_GRANULE & line = LINE_HELD then
      line := LINE_WRITEBACK;
      push_claim(g, EK_LINE_WRITEBACK, line_value);
      undefine line_value;
    else
      chain[g][0].phase := EP_SEND;
    endif;

  case EK_CLEAN_UNIQUE:
    if recall[g] = RC_SENT | dir[g] = GS_I then
      chain[g][0].lost := true;
    endif;
    if g = FULL_GRANULE & line = LINE_HELD then
      line := LINE_WRITEBACK;
      push_claim(g, EK_LINE_WRITEBACK, line_value);
      undefine line_value;
    else
      chain[g][0].phase := EP_SEND;
    endif;

  case EK_WRITEBACK:
    if dir[g] = GS_U then
      dir[g] := GS_I;
      release_region();
      chain[g][0].phase := EP_SEND;
    else
      if srsp[g].op != SRSP_NONE then error "response slot busy at writeback check"; endif;
      srsp[g].op := SRSP_WB_COMP;
      pop_head(g);
    endif;

  case EK_EVICT:
    dir[g] := GS_I;
    release_region();
    if evict_to_home then
      chain[g][0].phase := EP_SEND;
    else
      if srsp[g].op != SRSP_NONE then error "response slot busy at eviction check"; endif;
      srsp[g].op := SRSP_COMP;
      pop_head(g);
    endif;

  case EK_ACQUIRE, EK_FAR_ATOMIC:
    if dir[g] != GS_I then
      if recall[g] = RC_NONE then recall[g] := RC_PENDING; endif;
      chain[g][0].phase := EP_HOLD;
    elsif recall_open(g) then
      chain[g][0].phase := EP_HOLD;
    else
      chain[g][0].phase := EP_SEND;
    endif;

  else
    error "unexpected entry kind at check";
  endswitch;
endrule;

rule "recall answer releases held entry"
  chain_len[g] > 0 & exists i: chain_index_t do i < chain_len[g] & chain[g][i].phase = EP_HOLD endexists
  & !recall_open(g)
==>
  for i: chain_index_t do
    if i < chain_len[g] then
      if chain[g][i].phase = EP_HOLD then chain[g][i].phase := EP_WAIT; endif;
    endif;
  endfor;
endrule;

-- AGENT: FABRIC REQUESTS
rule "send request to home"
  chain_len[g] > 0 & chain[g][0].phase = EP_SEND & txreq[g].op = FREQ_NONE
==>
  switch chain[g][0].kind
  case EK_READ_SHARED: txreq[g].op := FREQ_READ_SHARED;
  case EK_READ_UNIQUE, EK_ACQUIRE: txreq[g].op := FREQ_READ_UNIQUE;
  case EK_CLEAN_UNIQUE:
    if chain[g][0].lost then txreq[g].op := FREQ_READ_UNIQUE; else txreq[g].op := FREQ_CLEAN_UNIQUE; endif;
  case EK_WRITEBACK, EK_LINE_WRITEBACK, EK_CLAIMED_WRITEBACK: txreq[g].op := FREQ_WRITEBACK;
  case EK_EVICT: txreq[g].op := FREQ_EVICT;
  case EK_FAR_ATOMIC: txreq[g].op := FREQ_ATOMIC;
  endswitch;
  txreq[g].allow_retry := !chain[g][0].no_retry;
  chain[g][0].phase := EP_SENT;
endrule;

rule "agent takes home response"
  rxrsp[g].op != FRSP_NONE
==>
  if chain_len[g] = 0 then error "home response with no tracker entry"; endif;
  switch rxrsp[g].op
  case FRSP_RETRY_ACK:
    if chain[g][0].phase != EP_SENT then error "RetryAck for an entry not sent"; endif;
    chain[g][0].phase := EP_RETRY;

  case FRSP_PCRD_GRANT:
    if chain[g][0].phase != EP_RETRY then error "credit grant with no request held"; endif;
    chain[g][0].phase := EP_SEND;
    chain[g][0].no_retry := true;

  case FRSP_COMP_DATA:
    if chain[g][0].phase != EP_SENT then error "CompData for an entry not sent"; endif;
    switch chain[g][0].kind
    case EK_READ_SHARED, EK_READ_UNIQUE:
      chain[g][0].granted := rxrsp[g].state;
      chain[g][0].value := rxrsp[g].value;
      chain[g][0].phase := EP_FILL;
    case EK_CLEAN_UNIQUE:
      if !chain[g][0].lost then error "CompData for an upgrade sent as CleanUnique"; endif;
      chain[g][0].granted := rxrsp[g].state;
      chain[g][0].value := rxrsp[g].value;
      chain[g][0].phase := EP_FILL;
    case EK_ACQUIRE:
      if line != LINE_ACQUIRE then error "acquisition data for a line not acquiring"; endif;
      line := LINE_HELD;
      line_value := rxrsp[g].value;
      chain[g][0].phase := EP_EXECUTE;
    else
      error "CompData for an entry that does not read";
    endswitch;

  case FRSP_COMP:
    if chain[g][0].phase != EP_SENT then error "Comp for an entry not sent"; endif;
    switch chain[g][0].kind
    case EK_CLEAN_UNIQUE:
      if chain[g][0].lost then error "Comp for an upgrade already lost"; endif;
      chain[g][0].granted := GS_U;
      chain[g][0].phase := EP_FILL;
    case EK_EVICT:
      if srsp[g].op != SRSP_NONE then error "response slot busy at eviction completion"; endif;
      srsp[g].op := SRSP_COMP;
      pop_head(g);
    case EK_FAR_ATOMIC:
      queue := queue - 1;
      if queue = 0 then far_mode := false; losses := 0; endif;
      pop_head(g);
    else
      error "Comp for an entry that expects none";
    endswitch;

  case FRSP_COMP_FAILED:
    if chain[g][0].phase != EP_SENT | chain[g][0].kind != EK_CLEAN_UNIQUE then error "unexpected CompFailed"; endif;
    chain[g][0].lost := true;
    chain[g][0].phase := EP_SEND;

  case FRSP_DBID_RESP:
    if chain[g][0].phase != EP_SENT
       | !(chain[g][0].kind = EK_WRITEBACK | chain[g][0].kind = EK_LINE_WRITEBACK | chain[g][0].kind = EK_CLAIMED_WRITEBACK) then
      error "unexpected DBIDResp";
    endif;
    chain[g][0].phase := EP_DATA;
  endswitch;
  rxrsp[g].op := FRSP_NONE;
  undefine rxrsp[g].state;
  undefine rxrsp[g].value;
endrule;

-- Completion update at P3. A read or a lost upgrade waits for a region
-- recall, a granted upgrade applies into the recall entry. The response goes
-- to the slice port at once, and CompAck does not wait for its acceptance.
rule "completion update"
  chain_len[g] > 0 & chain[g][0].phase = EP_FILL & srsp[g].op = SRSP_NONE
  & (!region_recall | (chain[g][0].kind = EK_CLEAN_UNIQUE & !chain[g][0].lost))
==>
  region_valid := true;
  dir[g] := chain[g][0].granted;
  if chain[g][0].kind = EK_CLEAN_UNIQUE & !chain[g][0].lost then
    srsp[g].op := SRSP_COMP;
  else
    srsp[g].op := SRSP_DATA;
    srsp[g].state := chain[g][0].granted;
    srsp[g].value := chain[g][0].value;
  endif;
  chain[g][0].phase := EP_ACK;
endrule;

rule "send CompAck"
  chain_len[g] > 0 & chain[g][0].phase = EP_ACK & txdat[g].op = FTX_NONE
==>
  txdat[g].op := FTX_COMP_ACK;
  pop_head(g);
endrule;

rule "send write data"
  chain_len[g] > 0 & chain[g][0].phase = EP_DATA & txdat[g].op = FTX_NONE
==>
  txdat[g].op := FTX_WRITE_DATA;
  txdat[g].valid := !chain[g][0].taken;
  if !chain[g][0].taken then txdat[g].value := chain[g][0].value; endif;
  switch chain[g][0].kind
  case EK_WRITEBACK:
    if srsp[g].op != SRSP_NONE then error "response slot busy at writeback completion"; endif;
    srsp[g].op := SRSP_WB_COMP;
    pop_head(g);
  case EK_LINE_WRITEBACK:
    line := LINE_NONE;
    pop_head(g);
  case EK_CLAIMED_WRITEBACK:
    pop_head(g);
  endswitch;
endrule;

-- AGENT: FABRIC SNOOPS
-- CompAck leaves before the slice accepts its response, so the home may snoop
-- the granule meanwhile. A snoop that would go to the slice waits until the
-- slice has accepted that response.
rule "snoop lookup"
  rxsnp[g] != SNP_NONE & !snoop_forwarded[g] & !txsnp_rsp[g].valid & recall[g] != RC_SENT
  & !(FILL_HOLDS_SNOOP & srsp[g].op != SRSP_NONE & snoop_forwards(g))
==>
  if claimed_writeback(g) then
    txsnp_rsp[g].valid := true;
    txsnp_rsp[g].kept := GS_I;
    txsnp_rsp[g].dirty := true;
    take_claimed_data(g, txsnp_rsp[g].value);
    rxsnp[g] := SNP_NONE;
  elsif g = FULL_GRANULE & line = LINE_HELD then
    txsnp_rsp[g].valid := true;
    txsnp_rsp[g].kept := GS_I;
    txsnp_rsp[g].dirty := true;
    txsnp_rsp[g].value := line_value;
    line := LINE_NONE;
    undefine line_value;
    if queue > 0 then
      if losses + 1 = LOSS_LIMIT then far_mode := true; losses := 0; else losses := losses + 1; endif;
    else
      losses := 0;
    endif;
    rxsnp[g] := SNP_NONE;
  elsif dir[g] != GS_I then
    if ssnp[g] != SNP_NONE then error "second snoop outstanding at the slice"; endif;
    ssnp[g] := rxsnp[g];
    snoop_forwarded[g] := true;
    if rxsnp[g] = SNP_UNIQUE then mark_upgrade_lost(g); endif;
  else
    txsnp_rsp[g].valid := true;
    txsnp_rsp[g].kept := GS_I;
    txsnp_rsp[g].dirty := false;
    rxsnp[g] := SNP_NONE;
  endif;
endrule;

-- Snoop and recall outcomes at P3. A clean-eviction notice can pass the
-- slice's snoop answer, so an outcome never raises the granule state. Dirty
-- data of a snoop always goes to the home, and a writeback that claimed the
-- same data then sends it marked invalid. A recall claims dirty data only
-- while the directory still shows U, otherwise a writeback claimed it first.
rule "slice snoop response"
  ssnp_rsp[g].valid
==>
  if snoop_forwarded[g] then
    txsnp_rsp[g].valid := true;
    txsnp_rsp[g].kept := ssnp_rsp[g].kept;
    txsnp_rsp[g].dirty := ssnp_rsp[g].dirty;
    if ssnp_rsp[g].dirty then
      txsnp_rsp[g].value := ssnp_rsp[g].value;
      if claimed_writeback(g) then take_claimed_data(g, txsnp_rsp[g].value); endif;
    endif;
    if dir[g] != GS_I then dir[g] := ssnp_rsp[g].kept; endif;
    if ssnp_rsp[g].kept = GS_I then mark_upgrade_lost(g); endif;
    release_region();
    snoop_forwarded[g] := false;
    rxsnp[g] := SNP_NONE;
  elsif recall[g] = RC_SENT then
    if ssnp_rsp[g].dirty & dir[g] = GS_U then
      push_claim(g, EK_CLAIMED_WRITEBACK, ssnp_rsp[g].value);
    endif;
    dir[g] := GS_I;
    end_granule_recall(g);
    release_region();
  else
    error "snoop response with nothing outstanding";
  endif;
  ssnp_rsp[g].valid := false;
  undefine ssnp_rsp[g].kept;
  undefine ssnp_rsp[g].dirty;
  undefine ssnp_rsp[g].value;
endrule;

-- AGENT: RECALL
rule "recall message"
  recall[g] = RC_PENDING & ssnp[g] = SNP_NONE & !snoop_forwarded[g] & !ssnp_rsp[g].valid
  & srsp[g].op = SRSP_NONE & !upgrade_at_home(g)
==>
  if dir[g] = GS_I then
    end_granule_recall(g);
  else
    mark_upgrade_lost(g);
    ssnp[g] := SNP_RECALL;
    recall[g] := RC_SENT;
  endif;
endrule;

-- ATOMIC UNIT
rule "atomic executes"
  g = FULL_GRANULE & line = LINE_HELD & queue > 0
==>
  if line_value != latest[g] then error "atomic does not see the latest store"; endif;
  line_value := 1 - line_value;
  latest[g] := line_value;
  gpu_dirty[g] := true;
  queue := queue - 1;
  if queue = 0 then losses := 0; endif;
  if chain_len[g] > 0 then
    if chain[g][0].kind = EK_ACQUIRE & chain[g][0].phase = EP_EXECUTE then chain[g][0].phase := EP_ACK; endif;
  endif;
endrule;

rule "atomic line acquire"
  g = FULL_GRANULE & line = LINE_NONE & queue > 0 & !far_mode & chain_len[g] < CHAIN_MAX
==>
  line := LINE_ACQUIRE;
  append(g, EK_ACQUIRE, 0);
endrule;

rule "far atomic"
  g = FULL_GRANULE & line = LINE_NONE & queue > 0 & far_mode & chain_len[g] < CHAIN_MAX
  & !exists i: chain_index_t do i < chain_len[g] & chain[g][i].kind = EK_FAR_ATOMIC endexists
==>
  append(g, EK_FAR_ATOMIC, 0);
endrule;

rule "atomic line given up"
  g = FULL_GRANULE & line = LINE_HELD & queue = 0
  & !exists i: chain_index_t do i < chain_len[g] & chain[g][i].kind = EK_ACQUIRE endexists
==>
  line := LINE_WRITEBACK;
  push_claim(g, EK_LINE_WRITEBACK, line_value);
  undefine line_value;
endrule;

-- HOME
rule "home takes agent request"
  txreq[g].op != FREQ_NONE & home[g].phase = HOME_IDLE & rxrsp[g].op = FRSP_NONE
==>
  switch txreq[g].op
  case FREQ_READ_SHARED:
    home_clear_cpus(g);
    rxrsp[g].op := FRSP_COMP_DATA;
    rxrsp[g].state := GS_S;
    rxrsp[g].value := home[g].memory;
    home[g].agent := GS_S;
    home[g].phase := HOME_WAIT_ACK;
  case FREQ_READ_UNIQUE:
    home_clear_cpus(g);
    rxrsp[g].op := FRSP_COMP_DATA;
    rxrsp[g].state := GS_U;
    rxrsp[g].value := home[g].memory;
    home[g].agent := GS_U;
    home[g].phase := HOME_WAIT_ACK;
  case FREQ_CLEAN_UNIQUE:
    if home[g].agent = GS_S then
      home_clear_cpus(g);
      rxrsp[g].op := FRSP_COMP;
      home[g].agent := GS_U;
      home[g].phase := HOME_WAIT_ACK;
    elsif home[g].agent = GS_I then
      rxrsp[g].op := FRSP_COMP_FAILED;
    else
      error "CleanUnique from an agent the home sees unique";
    endif;
  case FREQ_WRITEBACK:
    rxrsp[g].op := FRSP_DBID_RESP;
    home[g].phase := HOME_WAIT_DATA;
  case FREQ_EVICT:
    home[g].agent := GS_I;
    rxrsp[g].op := FRSP_COMP;
  case FREQ_ATOMIC:
    if home[g].agent != GS_I then
      rxsnp[g] := SNP_UNIQUE;
      home[g].phase := HOME_WAIT_SNOOP;
      home[g].user := HU_FAR_ATOMIC;
    else
      home_far_atomic(g);
    endif;
  endswitch;
  txreq[g].op := FREQ_NONE;
  undefine txreq[g].allow_retry;
endrule;

rule "home retries agent request"
  RETRY & g = FULL_GRANULE & txreq[g].op != FREQ_NONE & txreq[g].allow_retry & rxrsp[g].op = FRSP_NONE & !home[g].grant_owed
==>
  rxrsp[g].op := FRSP_RETRY_ACK;
  home[g].grant_owed := true;
  txreq[g].op := FREQ_NONE;
  undefine txreq[g].allow_retry;
endrule;

rule "home grants credit"
  home[g].grant_owed & rxrsp[g].op = FRSP_NONE
==>
  rxrsp[g].op := FRSP_PCRD_GRANT;
  home[g].grant_owed := false;
endrule;

rule "home takes agent data or ack"
  txdat[g].op != FTX_NONE
==>
  if txdat[g].op = FTX_COMP_ACK then
    if home[g].phase != HOME_WAIT_ACK then error "CompAck the home does not expect"; endif;
  else
    if home[g].phase != HOME_WAIT_DATA then error "write data the home does not expect"; endif;
    if txdat[g].valid then home_take_dirty(g, txdat[g].value); endif;
    home[g].agent := GS_I;
  endif;
  home[g].phase := HOME_IDLE;
  txdat[g].op := FTX_NONE;
  undefine txdat[g].valid;
  undefine txdat[g].value;
endrule;

rule "home takes snoop response"
  txsnp_rsp[g].valid
==>
  if home[g].phase != HOME_WAIT_SNOOP then error "snoop response the home does not expect"; endif;
  if txsnp_rsp[g].dirty then home_take_dirty(g, txsnp_rsp[g].value); endif;
  home[g].agent := txsnp_rsp[g].kept;
  switch home[g].user
  case HU_CPU_READ: home_finish_cpu(g, home[g].requester, false);
  case HU_CPU_WRITE: home_finish_cpu(g, home[g].requester, true);
  case HU_FAR_ATOMIC: home_far_atomic(g);
  endswitch;
  txsnp_rsp[g].valid := false;
  undefine txsnp_rsp[g].kept;
  undefine txsnp_rsp[g].dirty;
  undefine txsnp_rsp[g].value;
endrule;

ruleset c: cpu_t do
  rule "CPU read"
    !draining & (SECOND_GRANULE | g = FULL_GRANULE) & home[g].phase = HOME_IDLE & cpu[c][g].state = CS_I
  ==>
    if home[g].agent = GS_U then
      rxsnp[g] := SNP_SHARED;
      home[g].phase := HOME_WAIT_SNOOP;
      home[g].user := HU_CPU_READ;
      home[g].requester := c;
    else
      home_finish_cpu(g, c, false);
    endif;
  endrule;

  rule "CPU read unique"
    !draining & (SECOND_GRANULE | g = FULL_GRANULE) & home[g].phase = HOME_IDLE & cpu[c][g].state != CS_M
  ==>
    if home[g].agent != GS_I then
      rxsnp[g] := SNP_UNIQUE;
      home[g].phase := HOME_WAIT_SNOOP;
      home[g].user := HU_CPU_WRITE;
      home[g].requester := c;
    else
      home_finish_cpu(g, c, true);
    endif;
  endrule;

  rule "CPU store"
    !draining & g = FULL_GRANULE & cpu[c][g].state = CS_M
  ==>
    cpu[c][g].value := 1 - cpu[c][g].value;
    latest[g] := cpu[c][g].value;
  endrule;

  rule "CPU eviction"
    !draining & (SECOND_GRANULE | g = FULL_GRANULE) & home[g].phase = HOME_IDLE & cpu[c][g].state != CS_I
  ==>
    if cpu[c][g].state = CS_M then home[g].memory := cpu[c][g].value; endif;
    cpu[c][g].state := CS_I;
    undefine cpu[c][g].value;
  endrule;
endruleset;

endruleset;

-- REGION RECALL
rule "region recall starts"
  !draining & region_valid & !region_recall
==>
  region_recall := true;
  for g: granule_t do
    if dir[g] != GS_I & recall[g] = RC_NONE then recall[g] := RC_PENDING; endif;
  endfor;
endrule;

rule "region recall ends"
  region_recall & forall g: granule_t do recall[g] = RC_NONE | recall[g] = RC_DONE endforall
==>
  for g: granule_t do
    if dir[g] != GS_I then error "recall ends with a granule present"; endif;
    recall[g] := RC_NONE;
  endfor;
  region_recall := false;
  region_valid := false;
endrule;

rule "slice issues atomic"
  !draining & ATOMICS & queue < QUEUE_MAX
==>
  queue := queue + 1;
endrule;

-- PROPERTIES
invariant "at most one unique holder"
  forall g: granule_t do
    (slice[g].state = GS_U | (g = FULL_GRANULE & line = LINE_HELD) | exists c: cpu_t do cpu[c][g].state = CS_M endexists)
    ->
    ((slice[g].state = GS_U ? 1 : 0)
     + ((g = FULL_GRANULE & line = LINE_HELD) ? 1 : 0)
     + (exists c: cpu_t do cpu[c][g].state = CS_M endexists ? 1 : 0) = 1)
    & slice[g].state != GS_S
    & forall c: cpu_t do cpu[c][g].state != CS_S endforall
  endforall;

invariant "every copy holds the latest value"
  forall g: granule_t do
    (slice[g].state != GS_I -> slice[g].value = latest[g])
    & ((g = FULL_GRANULE & line = LINE_HELD & !(chain_len[g] > 0 & chain[g][0].kind = EK_ACQUIRE & chain[g][0].phase = EP_EXECUTE))
       -> line_value = latest[g])
    & forall c: cpu_t do cpu[c][g].state != CS_I -> cpu[c][g].value = latest[g] endforall
  endforall;

invariant "memory is latest when nobody holds dirty data"
  forall g: granule_t do
    (!gpu_dirty[g] & forall c: cpu_t do cpu[c][g].state != CS_M endforall) -> home[g].memory = latest[g]
  endforall;

invariant "inclusion"
  forall g: granule_t do
    (slice[g].state = GS_S -> region_valid & dir[g] != GS_I)
    & (slice[g].state = GS_U -> region_valid & dir[g] = GS_U)
  endforall;

-- DEADLOCK
-- Run with deadlock detection on stuck states. Once draining, a state that is
-- not quiescent and has no rule enabled is a deadlock.
function quiescent(): boolean;
begin
  return
  forall g: granule_t do
    chain_len[g] = 0 & sreq[g].op = SREQ_NONE & srsp[g].op = SRSP_NONE & ssnp[g] = SNP_NONE
    & !ssnp_rsp[g].valid & recall[g] = RC_NONE & !snoop_forwarded[g]
    & txreq[g].op = FREQ_NONE & rxrsp[g].op = FRSP_NONE & txdat[g].op = FTX_NONE
    & rxsnp[g] = SNP_NONE & !txsnp_rsp[g].valid & home[g].phase = HOME_IDLE & !home[g].grant_owed
  endforall
  & queue = 0 & !region_recall;
end;

rule "start draining"
  !draining
==>
  draining := true;
endrule;

rule "drained"
  draining & quiescent()
==>
endrule;

-- COVERAGE
-- A feature that the configuration leaves out counts as covered.
cover "far mode"
  !ATOMICS | (far_mode);
cover "upgrade sent as ReadUnique"
  exists i: chain_index_t do i < chain_len[FULL_GRANULE] & chain[FULL_GRANULE][i].kind = EK_CLEAN_UNIQUE
    & chain[FULL_GRANULE][i].lost & chain[FULL_GRANULE][i].phase = EP_SENT endexists;
cover "upgrade granted into a recall entry"
  region_recall & srsp[FULL_GRANULE].op = SRSP_COMP & slice[FULL_GRANULE].pending = SREQ_CLEAN_UNIQUE;
cover "writeback data taken by a snoop"
  exists i: chain_index_t do i < chain_len[FULL_GRANULE] & chain[FULL_GRANULE][i].kind = EK_WRITEBACK
    & chain[FULL_GRANULE][i].taken endexists;
cover "writeback completed unsent"
  srsp[FULL_GRANULE].op = SRSP_WB_COMP & !slice[FULL_GRANULE].wb_full;
cover "recall claimed dirty data"
  exists i: chain_index_t do i < chain_len[FULL_GRANULE] & chain[FULL_GRANULE][i].kind = EK_CLAIMED_WRITEBACK endexists;
cover "snoop during acquisition"
  !ATOMICS | (line = LINE_ACQUIRE & rxsnp[FULL_GRANULE] != SNP_NONE);
cover "atomic line taken by a snoop"
  !ATOMICS | (line = LINE_NONE & losses > 0);
cover "atomic unit writes back for a slice request"
  !ATOMICS | (exists i: chain_index_t do i < chain_len[FULL_GRANULE] & chain[FULL_GRANULE][i].kind = EK_LINE_WRITEBACK endexists
  & exists i: chain_index_t do i < chain_len[FULL_GRANULE] & chain[FULL_GRANULE][i].kind != EK_LINE_WRITEBACK endexists);
cover "far atomic at the home"
  !ATOMICS | (txreq[FULL_GRANULE].op = FREQ_ATOMIC);
cover "region recall with both granules"
  !SECOND_GRANULE | (recall[0] != RC_NONE & recall[1] != RC_NONE);
cover "CompAck sent before the slice accepted its fill"
  srsp[FULL_GRANULE].op = SRSP_DATA & home[FULL_GRANULE].phase != HOME_WAIT_ACK
  & !exists i: chain_index_t do i < chain_len[FULL_GRANULE] & chain[FULL_GRANULE][i].phase = EP_ACK endexists;
cover "snoop held by an unaccepted fill"
  srsp[FULL_GRANULE].op = SRSP_DATA & rxsnp[FULL_GRANULE] != SNP_NONE & !snoop_forwarded[FULL_GRANULE];
cover "held under Retry"
  !RETRY | (chain_len[FULL_GRANULE] > 0 & chain[FULL_GRANULE][0].phase = EP_RETRY);
