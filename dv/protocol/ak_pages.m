-- Event store page and crossing lifecycle

const
  PAGES: 4;
  LISTS: 2;
  IDS: 3;
  NUMBERS: 6;
  LATENCY: 1;
  QUEUE: 2;
  ACCEPTS: 2;
  UPSETS: 0;
  RESYNCS: 0;

type
  page_t: scalarset(PAGES);
  list_t: scalarset(LISTS);
  id_t: 0..IDS-1;
  number_t: 0..NUMBERS-1;
  count_t: 0..PAGES;
  slot_t: 0..QUEUE-1;
  fill_t: 0..QUEUE;
  pending_t: 0..NUMBERS;

  -- ghost name of one crossing
  tag_t: record
    known: boolean;
    number: number_t;
    epoch: boolean;
  end;

  chain_t: record
    head: page_t;
    tail: page_t;
    count: count_t;
    flagged: boolean;
    tag: tag_t;
  end;

  descriptor_t: record
    valid: boolean;
    expired: boolean;
    bad: boolean;
    number: number_t;
    chain: chain_t;
  end;

  list_state_t: record
    live: boolean;
    popping: boolean;
    head: page_t;
    tail: page_t;
  end;

  kind_t: enum { LIVE, EXPIRED, RESYNC };

  entry_t: record
    kind: kind_t;
    number: number_t;
    tag: tag_t;
    overflow: boolean;
    copied: boolean;
    copy: chain_t;
    duty: boolean;
    quarantine: boolean;
  end;

  phase_t: enum { RUN, DRAIN, REBUILT };

var
  -- store
  link: array[page_t] of page_t;
  link_bad: array[page_t] of boolean;
  page_tag: array[page_t] of tag_t;
  retired: array[page_t] of boolean;
  upsets: 0..UPSETS;
  accepts: 0..ACCEPTS;
  resyncs: 0..RESYNCS;

  -- free lists and buffer
  lists: array[list_t] of list_state_t;
  buffer_valid: boolean;
  buffer: page_t;
  splice_valid: boolean;
  splice: chain_t;

  -- writer
  now: number_t;
  epoch: boolean;
  open: boolean;
  open_chain: chain_t;
  latest: array[id_t] of tag_t;

  -- descriptor table
  table: array[id_t] of descriptor_t;
  side_valid: boolean;
  side: chain_t;

  -- zone reader
  zone_next: number_t;
  zone_pending: pending_t;
  zone_bad: array[id_t] of boolean;

  -- trigger unit
  queue: array[slot_t] of entry_t;
  fill: fill_t;
  reading: boolean;
  sent: boolean;
  read_page: page_t;
  read_left: count_t;
  read_flagged: boolean;
  read_tag: tag_t;
  expiry: number_t;

  -- control
  phase: phase_t;

-- Crossing arithmetic

function Age(id: id_t): id_t;
begin
  return ((now % IDS) + IDS - id) % IDS;
end;

function Back(n: number_t; steps: number_t): number_t;
begin
  return (n + NUMBERS - steps) % NUMBERS;
end;

function Span(older: number_t; newer: number_t): number_t;
begin
  return (newer + NUMBERS - older) % NUMBERS;
end;

function Next(n: number_t): number_t;
begin
  return (n + 1) % NUMBERS;
end;

-- Ownership bookkeeping

procedure CountChain(var seen: array[page_t] of 0..15; c: chain_t);
var p: page_t; k: count_t;
begin
  if c.count > 0 then
    p := c.tail;
    k := c.count;
    while k > 1 do
      seen[p] := seen[p] + 1;
      if isundefined(link[p]) then
        error "chain link undefined";
      endif;
      p := link[p];
      k := k - 1;
    end;
    if p != c.head then
      error "chain walk does not end at its head";
    endif;
    seen[p] := seen[p] + 1;
  endif;
end;

procedure CountList(var seen: array[page_t] of 0..15; l: list_t);
var p: page_t; k: count_t;
begin
  p := lists[l].head;
  k := 0;
  while p != lists[l].tail do
    seen[p] := seen[p] + 1;
    if isundefined(link[p]) then
      error "free list link undefined";
    endif;
    p := link[p];
    k := k + 1;
    if k = PAGES then
      error "free list does not reach its tail";
    endif;
  end;
  seen[p] := seen[p] + 1;
end;

function OwnedOnce(): boolean;
var seen: array[page_t] of 0..15;
begin
  for q: page_t do
    seen[q] := 0;
    if retired[q] then
      seen[q] := 1;
    endif;
  endfor;
  for l: list_t do
    if lists[l].live then
      CountList(seen, l);
    endif;
  endfor;
  if buffer_valid then
    seen[buffer] := seen[buffer] + 1;
  endif;
  if open then
    CountChain(seen, open_chain);
  endif;
  for i: id_t do
    if table[i].valid & !table[i].expired then
      CountChain(seen, table[i].chain);
    endif;
  endfor;
  if side_valid then
    CountChain(seen, side);
  endif;
  for s: slot_t do
    if s < fill then
      if queue[s].duty then
        CountChain(seen, queue[s].copy);
      endif;
    endif;
  endfor;
  if splice_valid then
    CountChain(seen, splice);
  endif;
  return forall q: page_t do seen[q] = 1 endforall;
end;

function InFreeList(p: page_t): boolean;
var q: page_t; k: count_t;
begin
  if buffer_valid & buffer = p then
    return true;
  endif;
  for l: list_t do
    if lists[l].live then
      q := lists[l].head;
      k := 0;
      while q != lists[l].tail & k < PAGES do
        if q = p then
          return true;
        endif;
        q := link[q];
        k := k + 1;
      end;
      if q = p then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

-- Ghost moves

procedure RetireChain(c: chain_t);
var p: page_t; k: count_t;
begin
  if c.count > 0 then
    p := c.tail;
    k := c.count;
    while k > 0 do
      retired[p] := true;
      if k > 1 then
        p := link[p];
      endif;
      k := k - 1;
    end;
  endif;
end;

procedure RetireRest(l: list_t);
var p: page_t; q: page_t;
begin
  p := lists[l].head;
  while p != lists[l].tail do
    q := link[p];
    if p != lists[l].head then
      undefine link[p];
      link_bad[p] := false;
    endif;
    p := q;
    retired[p] := true;
  end;
  undefine link[p];
  link_bad[p] := false;
end;

procedure ForgetTags(c: chain_t);
var p: page_t; k: count_t;
begin
  p := c.tail;
  k := c.count;
  while k > 0 do
    undefine page_tag[p];
    if k > 1 then
      p := link[p];
    endif;
    k := k - 1;
  end;
end;

procedure EmptyChain(var c: chain_t);
begin
  undefine c;
  c.count := 0;
  c.flagged := false;
end;

procedure Rebuild();
var k: 0..LISTS-1; j: 0..LISTS; last: array[list_t] of page_t; first: array[list_t] of boolean;
begin
  for l: list_t do
    first[l] := true;
    undefine last[l];
  endfor;
  undefine link;
  k := 0;
  for p: page_t do
    link_bad[p] := false;
    retired[p] := false;
    undefine page_tag[p];
    j := 0;
    for l: list_t do
      if j = k then
        if first[l] then
          lists[l].head := p;
          first[l] := false;
        else
          link[last[l]] := p;
        endif;
        last[l] := p;
      endif;
      j := j + 1;
    endfor;
    k := (k + 1) % LISTS;
  endfor;
  for l: list_t do
    lists[l].live := true;
    lists[l].popping := false;
    lists[l].tail := last[l];
  endfor;
  buffer_valid := false;
  undefine buffer;
  undefine table;
  for i: id_t do
    table[i].valid := false;
    zone_bad[i] := false;
  endfor;
  side_valid := false;
  undefine side;
end;

procedure Restart();
begin
  now := 0;
  expiry := 0;
  zone_next := 0;
  zone_pending := 0;
  epoch := !epoch;
  open := true;
  EmptyChain(open_chain);
  latest[0].known := true;
  latest[0].number := 0;
  latest[0].epoch := epoch;
end;

procedure Shift();
begin
  for s: slot_t do
    if s < QUEUE - 1 then
      queue[s] := queue[s + 1];
    endif;
  endfor;
  undefine queue[QUEUE - 1];
  fill := fill - 1;
end;

-- Report a cut walk so that the chain is never freed

procedure ReportBadLink(n: number_t);
var found: boolean;
begin
  if queue[0].duty then
    queue[0].quarantine := true;
  elsif Span(n, now) <= Span(expiry, now) then
    zone_bad[n % IDS] := true;
  else
    found := false;
    for s: slot_t do
      if s < fill & !found then
        if queue[s].duty & queue[s].number = n then
          queue[s].quarantine := true;
          found := true;
        endif;
      endif;
    endfor;
    -- no holder: the expiry engine has quarantined the chain already
    if !found & !retired[read_page] then
      error "bad link reported for a chain with no owner";
    endif;
  endif;
end;

startstate "reset"
begin
  undefine link;
  undefine link_bad;
  undefine page_tag;
  undefine retired;
  undefine lists;
  undefine queue;
  undefine splice;
  undefine latest;
  for i: id_t do
    latest[i].known := false;
  endfor;
  splice_valid := false;
  fill := 0;
  reading := false;
  sent := false;
  undefine read_page;
  undefine read_left;
  undefine read_flagged;
  undefine read_tag;
  phase := RUN;
  epoch := true;
  upsets := 0;
  accepts := 0;
  resyncs := 0;
  Rebuild();
  Restart();
end;

-- Free-list manager

ruleset l: list_t do
  rule "pop issue"
    phase = RUN & !buffer_valid & lists[l].live & lists[l].head != lists[l].tail
    & forall m: list_t do !lists[m].popping endforall
  ==>
  begin
    lists[l].popping := true;
  end;

  rule "pop data"
    lists[l].popping
  ==>
  begin
    if buffer_valid then
      error "pop data with a full buffer";
    endif;
    buffer_valid := true;
    buffer := lists[l].head;
    lists[l].popping := false;
    if link_bad[buffer] then
      RetireRest(l);
      lists[l].live := false;
      undefine lists[l].head;
      undefine lists[l].tail;
    else
      lists[l].head := link[buffer];
    endif;
    undefine link[buffer];
    link_bad[buffer] := false;
  end;

  rule "splice"
    splice_valid & lists[l].live
  ==>
  begin
    if splice.count = 0 then
      error "splice of an empty chain";
    endif;
    ForgetTags(splice);
    link[lists[l].tail] := splice.tail;
    link_bad[lists[l].tail] := false;
    lists[l].tail := splice.head;
    splice_valid := false;
    undefine splice;
  end;
endruleset;

rule "splice with every list retired"
  splice_valid & forall l: list_t do !lists[l].live endforall
==>
begin
  RetireChain(splice);
  splice_valid := false;
  undefine splice;
end;

-- Writer

rule "record write"
  phase = RUN & open & buffer_valid
==>
var p: page_t;
begin
  p := buffer;
  buffer_valid := false;
  undefine buffer;
  if open_chain.count = 0 then
    undefine link[p];
    open_chain.head := p;
  else
    link[p] := open_chain.tail;
  endif;
  link_bad[p] := false;
  page_tag[p].known := true;
  page_tag[p].number := now;
  page_tag[p].epoch := epoch;
  open_chain.tail := p;
  open_chain.count := open_chain.count + 1;
end;

rule "close"
  open & (!table[now % IDS].valid | table[now % IDS].expired | phase != RUN)
==>
begin
  open_chain.tag.known := true;
  open_chain.tag.number := now;
  open_chain.tag.epoch := epoch;
  if phase != RUN then
    open_chain.flagged := true;
  endif;
  if !table[now % IDS].valid | table[now % IDS].expired then
    table[now % IDS].valid := true;
    table[now % IDS].expired := false;
    table[now % IDS].bad := false;
    table[now % IDS].number := now;
    table[now % IDS].chain := open_chain;
  else
    -- slot still held while the expiry engine is frozen: zone reader only
    side_valid := true;
    side := open_chain;
  endif;
  open := false;
  EmptyChain(open_chain);
  zone_pending := zone_pending + 1;
end;

rule "crossing strobe"
  phase = RUN & !open
==>
begin
  if Span(expiry, Next(now)) >= NUMBERS - 1 then
    error "crossing numbers alias in the window";
  endif;
  now := Next(now);
  open := true;
  EmptyChain(open_chain);
  latest[now % IDS].known := true;
  latest[now % IDS].number := now;
  latest[now % IDS].epoch := epoch;
end;

-- Zone reader

rule "zone read"
  zone_pending > 0
==>
var c: chain_t; p: page_t; k: count_t;
begin
  if side_valid & zone_pending = 1 then
    c := side;
  else
    if !table[zone_next % IDS].valid | table[zone_next % IDS].expired
       | table[zone_next % IDS].number != zone_next then
      error "zone reader finds no descriptor for its crossing";
    endif;
    c := table[zone_next % IDS].chain;
  endif;

  -- walk the whole chain at once because nothing but an upset can change it meanwhile
  if c.count > 0 then
    p := c.tail;
    k := c.count;
    while k > 0 do
      if page_tag[p] != c.tag | InFreeList(p) then
        error "zone reader reads a page its crossing does not own";
      endif;
      if k > 1 & link_bad[p] then
        zone_bad[zone_next % IDS] := true;
        k := 1;
      endif;
      if k > 1 then
        p := link[p];
      endif;
      k := k - 1;
    end;
  endif;
  zone_next := Next(zone_next);
  zone_pending := zone_pending - 1;
end;

-- Expiry engine

rule "expire"
  phase = RUN & zone_next != expiry & Span(expiry, now) >= LATENCY + 1
  & (splice_valid -> (table[expiry % IDS].chain.count = 0 | table[expiry % IDS].bad | zone_bad[expiry % IDS]
                       | exists s: slot_t do s < fill & queue[s].kind = LIVE & !queue[s].copied
                                                 & queue[s].number = expiry endexists))
==>
var i: id_t; newest: fill_t; found: boolean;
begin
  i := expiry % IDS;
  if !table[i].valid | table[i].expired | table[i].number != expiry then
    error "expiry engine finds a foreign descriptor";
  endif;
  if table[i].bad | zone_bad[i] then
    RetireChain(table[i].chain);
  else
    found := false;
    for s: slot_t do
      if s < fill then
        -- an entry that holds a copy never matches again: a stalled readout can keep it past a wrap
        if queue[s].kind = LIVE & !queue[s].copied & queue[s].number = expiry then
          queue[s].copied := true;
          queue[s].copy := table[i].chain;
          found := true;
          newest := s;
        endif;
      endif;
    endfor;
    if found then
      if table[i].chain.count > 0 then
        queue[newest].duty := true;
      endif;
    elsif table[i].chain.count > 0 then
      splice_valid := true;
      splice := table[i].chain;
    endif;
  endif;
  undefine table[i];
  table[i].valid := true;
  table[i].expired := true;
  zone_bad[i] := false;
  expiry := Next(expiry);
end;

-- Trigger unit

ruleset id: id_t do
  rule "accept"
    accepts < ACCEPTS & (fill < QUEUE | !queue[QUEUE - 1].overflow)
  ==>
  var a: id_t; n: number_t;
  begin
    accepts := accepts + 1;
    if fill = QUEUE then
      queue[QUEUE - 1].overflow := true;
    else
      a := Age(id);
      n := Back(now, a);
      undefine queue[fill];
      queue[fill].overflow := false;
      queue[fill].copied := false;
      queue[fill].duty := false;
      queue[fill].quarantine := false;
      if phase != RUN then
        queue[fill].kind := RESYNC;
      elsif a <= LATENCY & a <= Span(expiry, now) then
        queue[fill].kind := LIVE;
        queue[fill].number := n;
        queue[fill].tag := latest[id];
      else
        queue[fill].kind := EXPIRED;
      endif;
      fill := fill + 1;
    endif;
  end;
endruleset;

rule "event start"
  fill > 0 & !reading & !sent
  & !(queue[0].kind = LIVE & !queue[0].copied & open & queue[0].number = now)
==>
var c: chain_t; flagged: boolean; i: id_t;
begin
  flagged := true;
  if queue[0].kind = LIVE then
    i := queue[0].number % IDS;
    if queue[0].copied then
      c := queue[0].copy;
      flagged := c.flagged;
    elsif table[i].valid & !table[i].expired & !table[i].bad & table[i].number = queue[0].number then
      c := table[i].chain;
      flagged := c.flagged;
    endif;
  endif;
  if !flagged then
    if !queue[0].tag.known | c.tag != queue[0].tag then
      error "unflagged event carries another crossing";
    endif;
  endif;
  if !flagged & c.count > 0 then
    reading := true;
    read_page := c.tail;
    read_left := c.count;
    read_flagged := false;
    read_tag := c.tag;
  else
    sent := true;
  endif;
end;

rule "event read"
  reading
==>
begin
  if !read_flagged then
    if page_tag[read_page] != read_tag | InFreeList(read_page) then
      error "event reads a page its crossing does not own";
    endif;
  endif;
  if read_left > 1 & link_bad[read_page] then
    read_flagged := true;
    ReportBadLink(queue[0].number);
    read_left := 1;
  endif;
  if read_left = 1 then
    reading := false;
    sent := true;
    undefine read_page;
    undefine read_left;
    undefine read_flagged;
    undefine read_tag;
  else
    read_page := link[read_page];
    read_left := read_left - 1;
  endif;
end;

rule "event sent"
  sent & (queue[0].duty & phase = RUN & !queue[0].quarantine -> !splice_valid)
==>
begin
  if queue[0].duty then
    if phase != RUN then
      -- frees frozen: the rebuild reclaims the chain
      RetireChain(queue[0].copy);
    elsif queue[0].quarantine then
      RetireChain(queue[0].copy);
    else
      splice_valid := true;
      splice := queue[0].copy;
    endif;
  endif;
  sent := false;
  Shift();
end;

-- Uncorrectable errors

function LinkFollowed(p: page_t): boolean;
begin
  if InFreeList(p) then
    return !(buffer_valid & buffer = p) & !exists l: list_t do lists[l].live & lists[l].tail = p endexists;
  endif;
  return !retired[p] & !exists l: list_t do lists[l].popping endexists
         & !(open & open_chain.count > 0 & open_chain.head = p)
         & !exists i: id_t do table[i].valid & !table[i].expired & table[i].chain.count > 0
                               & table[i].chain.head = p endexists;
end;

ruleset p: page_t do
  rule "link upset"
    upsets < UPSETS & LinkFollowed(p)
  ==>
  begin
    link_bad[p] := true;
    upsets := upsets + 1;
  end;
endruleset;

ruleset i: id_t do
  rule "descriptor upset"
    upsets < UPSETS & table[i].valid & !table[i].expired
  ==>
  begin
    table[i].bad := true;
    upsets := upsets + 1;
  end;
endruleset;

-- Resync

rule "resync start"
  phase = RUN & resyncs < RESYNCS
==>
begin
  resyncs := resyncs + 1;
  phase := DRAIN;
  for s: slot_t do
    if s < fill & !(s = 0 & (reading | sent)) then
      queue[s].kind := RESYNC;
    endif;
  endfor;
end;

rule "resync rebuild"
  phase = DRAIN & !open & zone_pending = 0 & !reading & !sent & !splice_valid
  & forall l: list_t do !lists[l].popping endforall
==>
begin
  for s: slot_t do
    if s < fill then
      queue[s].copied := false;
      queue[s].duty := false;
      undefine queue[s].copy;
    endif;
  endfor;
  Rebuild();
  phase := REBUILT;
end;

rule "marked strobe"
  phase = REBUILT
==>
begin
  Restart();
  phase := RUN;
end;

-- Properties

invariant "every page has exactly one owner"
  OwnedOnce();

invariant "queue entries are consistent"
  forall s: slot_t do
    s < fill -> ((queue[s].duty -> queue[s].copied) & (queue[s].kind = EXPIRED -> !queue[s].copied))
  endforall;

liveness "every accept is answered"
  fill = 0;

