-- SIZES
const
  CREDITS: 3;          -- RXSNP credits, enough for one snoop per cycle over the loop
  RETURN_DELAY: 2;     -- cycles from credit return to its use by the home
  UPDATES_MAX: 2;      -- snoop outcomes waiting for P0
  WAIT_LIMIT: 4;       -- cycles at the arbiter before a credit is withheld
  WAIT_BOUND: 7;       -- cycles a non-snoop operation may wait
  ESCALATE: true;      -- a starved operation goes ahead of the other non-snoop sources

-- TYPES
type
  source_t: enum { SRC_UPDATE, SRC_CHECK, SRC_RECALL, SRC_SCRUB };
  wait_t: 0..WAIT_BOUND+1;
  delay_t: 1..RETURN_DELAY;

-- STATE
var
  home_credits: 0..CREDITS;
  returning: array[delay_t] of 0..CREDITS;  -- credits on their way back to the home
  withheld: boolean;
  snoops: 0..CREDITS;                       -- snoops in the RX buffer
  pending: array[source_t] of boolean;      -- an operation waits at P0
  waited: array[source_t] of wait_t;
  updates: 0..UPDATES_MAX;

function starved(s: source_t): boolean;
begin
  return pending[s] & waited[s] >= WAIT_LIMIT;
end;

function any_starved(): boolean;
begin
  return exists s: source_t do starved(s) endexists;
end;

startstate "reset"
  home_credits := CREDITS;
  for d: delay_t do returning[d] := 0; endfor;
  withheld := false;
  snoops := 0;
  for s: source_t do pending[s] := false; waited[s] := 0; endfor;
  updates := 0;
endstartstate;

-- CLOCK
-- One firing is one cycle. The home sends a snoop whenever it has a credit
-- or not at all, each lookup may bring a snoop outcome later, and the other
-- sources raise requests at will.
ruleset send: boolean; outcome: boolean; new_check: boolean; new_recall: boolean; new_scrub: boolean do
rule "cycle"
  (send -> home_credits > 0)
  & (new_check -> !pending[SRC_CHECK])
  & (new_recall -> !pending[SRC_RECALL])
  & (new_scrub -> !pending[SRC_SCRUB])
==>
var winner: source_t;
var served: boolean;
var lookup: boolean;
var back: 0..CREDITS;
begin
  -- P0 arbitration
  served := false;
  lookup := false;
  if ESCALATE & any_starved() then
    -- oldest starved operation first, priority order on a tie
    for s: source_t do
      if starved(s) & !served then
        if forall t: source_t do !starved(t) | waited[t] <= waited[s] endforall then
          winner := s;
          served := true;
        endif;
      endif;
    endfor;
    if !served then error "no starved operation chosen"; endif;
  endif;
  if !served & snoops > 0 then
    lookup := true;
  endif;
  if !served & !lookup then
    for s: source_t do
      if pending[s] & !served then
        winner := s;
        served := true;
      endif;
    endfor;
  endif;

  -- serve
  back := 0;
  if lookup then
    snoops := snoops - 1;
    if any_starved() & !withheld then withheld := true; else back := back + 1; endif;
  endif;
  if served then
    pending[winner] := false;
    waited[winner] := 0;
    if winner = SRC_UPDATE & updates > 0 then
      updates := updates - 1;
      if updates > 0 then pending[SRC_UPDATE] := true; endif;
    endif;
  endif;
  if withheld & !any_starved() then
    withheld := false;
    back := back + 1;
  endif;

  -- waiting
  for s: source_t do
    if pending[s] then
      if waited[s] > WAIT_BOUND then error "operation starved at the arbiter"; endif;
      waited[s] := waited[s] + 1;
    endif;
  endfor;

  -- credit loop
  home_credits := home_credits + returning[1];
  for d: delay_t do
    if d < RETURN_DELAY then returning[d] := returning[d+1]; endif;
  endfor;
  returning[RETURN_DELAY] := back;
  if send then
    home_credits := home_credits - 1;
    snoops := snoops + 1;
  endif;

  -- new operations
  if lookup & outcome & updates < UPDATES_MAX then
    updates := updates + 1;
    pending[SRC_UPDATE] := true;
  endif;
  if new_check then pending[SRC_CHECK] := true; endif;
  if new_recall then pending[SRC_RECALL] := true; endif;
  if new_scrub then pending[SRC_SCRUB] := true; endif;
endrule;
endruleset;

function in_return(): 0..CREDITS;
var n: 0..CREDITS;
begin
  n := 0;
  for d: delay_t do n := n + returning[d]; endfor;
  return n;
end;

invariant "credits are conserved"
  home_credits + snoops + in_return() + (withheld ? 1 : 0) = CREDITS;

invariant "no operation waits past the bound"
  forall s: source_t do pending[s] -> waited[s] <= WAIT_BOUND endforall;
