-- Store writer pipeline, cycle by cycle

const
  PAGES: 4;
  BANKS: 2;
  SLOTS: 2;
  CROSSINGS: 2;
  DEPTH: 2;
  BUFFER: 1;
  POP_CYCLES: 2;
  RECORDS: 4;

type
  page_t: 0..PAGES-1;
  bank_t: 0..BANKS-1;
  slot_t: 0..SLOTS-1;
  crossing_t: 0..CROSSINGS-1;
  index_t: 0..RECORDS-1;
  count_t: 0..RECORDS;
  depth_t: 0..DEPTH;
  buffer_t: 0..BUFFER;
  choice_t: 0..CROSSINGS;

  -- ghost identity of one record
  record_t: record
    crossing: crossing_t;
    generation: boolean;
    index: index_t;
  end;

  pointers_t: record
    head: page_t;
    tail: page_t;
    before: page_t;
    count: count_t;
    full: boolean;
  end;

  entry_t: record
    open: boolean;
    closing: boolean;
    generation: boolean;
    pointers: pointers_t;
    taken: count_t;
    dropped: count_t;
  end;

  write_t: record
    page: page_t;
    slot: slot_t;
    link: page_t;
    data: record_t;
  end;

var
  -- store
  link: array[page_t] of page_t;
  data: array[page_t] of array[slot_t] of record_t;
  owner: array[page_t] of choice_t;

  -- free lists, one per bank at reset, and the page buffer
  free: array[bank_t] of array[page_t] of boolean;
  buffer: array[0..BUFFER-1] of page_t;
  buffered: buffer_t;
  popping: boolean;
  pop_list: bank_t;
  pop_page: page_t;
  pop_timer: 0..POP_CYCLES;

  -- pointer cache
  cache: array[crossing_t] of entry_t;

  -- pipeline: stage 0 reads the cache, stage 1 modifies and writes it back
  valid0: boolean;
  crossing0: crossing_t;
  valid1: boolean;
  crossing1: crossing_t;
  read1: pointers_t;

  -- record queues
  queue: array[bank_t] of array[0..DEPTH-1] of write_t;
  queued: array[bank_t] of depth_t;

function Bank(p: page_t): bank_t;
begin
  return p % BANKS;
end;

function ListSize(l: bank_t): 0..PAGES;
var n: 0..PAGES;
begin
  n := 0;
  for p: page_t do
    if free[l][p] then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function Pending(x: crossing_t): boolean;
begin
  if (valid0 & crossing0 = x) | (valid1 & crossing1 = x) then
    return true;
  endif;
  for b: bank_t do
    for k: 0..DEPTH-1 do
      if k < queued[b] then
        if queue[b][k].data.crossing = x then
          return true;
        endif;
      endif;
    endfor;
  endfor;
  return false;
end;

procedure Fresh(x: crossing_t);
begin
  undefine cache[x].pointers.head;
  undefine cache[x].pointers.tail;
  undefine cache[x].pointers.before;
  cache[x].pointers.count := 0;
  cache[x].pointers.full := false;
  cache[x].taken := 0;
  cache[x].dropped := 0;
  cache[x].open := true;
  cache[x].closing := false;
end;

-- Check the chain at close, then free it onto the shorter list

procedure Close(x: crossing_t);
var p: page_t; pages: count_t; used: 0..SLOTS; n: count_t; target: bank_t;
begin
  if Pending(x) then
    error "close precedes a pending write";
  endif;
  if cache[x].taken != cache[x].pointers.count + cache[x].dropped then
    error "record lost";
  endif;
  if cache[x].pointers.full != (cache[x].dropped > 0) then
    error "full flag does not match the drops";
  endif;
  n := cache[x].pointers.count;
  if n > 0 then
    p := cache[x].pointers.tail;
    used := ((n - 1) % SLOTS) + 1;
    pages := 0;
    while n > 0 do
      if owner[p] != x then
        error "chain runs through a page the crossing does not own";
      endif;
      for s: slot_t do
        if s < used then
          if isundefined(data[p][s].index) then
            error "record missing from its page";
          endif;
          if data[p][s].crossing != x | data[p][s].generation != cache[x].generation
             | data[p][s].index != n - used + s then
            error "record in the wrong place";
          endif;
        endif;
      endfor;
      pages := pages + 1;
      if pages = 2 & cache[x].pointers.before != p then
        error "page before the tail is wrong";
      endif;
      n := n - used;
      used := SLOTS;
      if n > 0 then
        p := link[p];
      endif;
    end;
    if p != cache[x].pointers.head then
      error "chain does not end at its head";
    endif;

    -- splice
    if ListSize(0) <= ListSize(1) then
      target := 0;
    else
      target := 1;
    endif;
    for q: page_t do
      if owner[q] = x then
        owner[q] := CROSSINGS;
        free[target][q] := true;
        undefine data[q];
        undefine link[q];
      endif;
    endfor;
  endif;
  cache[x].generation := !cache[x].generation;
  Fresh(x);
end;

startstate "reset"
begin
  undefine link;
  undefine data;
  for p: page_t do
    owner[p] := CROSSINGS;
    for l: bank_t do
      free[l][p] := Bank(p) = l;
    endfor;
  endfor;
  undefine buffer;
  buffered := 0;
  popping := false;
  undefine pop_list;
  undefine pop_page;
  pop_timer := 0;
  for x: crossing_t do
    cache[x].generation := false;
    Fresh(x);
  endfor;
  valid0 := false;
  undefine crossing0;
  valid1 := false;
  undefine crossing1;
  undefine read1;
  undefine queue;
  for b: bank_t do
    queued[b] := 0;
  endfor;
end;

-- One clock cycle: input cluster, bank held by a reader, close request

ruleset x: crossing_t do
  rule "close request"
    !cache[x].closing
  ==>
  begin
    cache[x].closing := true;
  end;
endruleset;

ruleset input: choice_t; held: 0..BANKS do
  rule "cycle"
    input < CROSSINGS -> (!cache[input].closing & cache[input].taken < RECORDS)
  ==>
  var stall: boolean; v: pointers_t; early: pointers_t; w: write_t; p: page_t; pick: buffer_t; b: bank_t;
      bypass: boolean; drop: boolean; found: boolean;
  begin
    -- grant one queued write per bank not held by a reader
    for g: bank_t do
      if queued[g] > 0 & held != g + 1 then
        w := queue[g][0];
        if owner[w.page] != w.data.crossing then
          error "record written to a page its crossing does not own";
        endif;
        if !isundefined(data[w.page][w.slot].index) then
          error "record overwritten";
        endif;
        data[w.page][w.slot] := w.data;
        if w.slot = 0 then
          if isundefined(w.link) then
            undefine link[w.page];
          else
            link[w.page] := w.link;
          endif;
        elsif (isundefined(link[w.page]) != isundefined(w.link)) then
          error "records of one page carry different links";
        elsif !isundefined(w.link) then
          if link[w.page] != w.link then
            error "records of one page carry different links";
          endif;
        endif;
        for k: 0..DEPTH-1 do
          if k < DEPTH - 1 then
            queue[g][k] := queue[g][k + 1];
          endif;
        endfor;
        undefine queue[g][DEPTH - 1];
        queued[g] := queued[g] - 1;
      endif;
    endfor;

    -- return a pop
    if popping then
      if pop_timer > 1 then
        pop_timer := pop_timer - 1;
      else
        buffer[buffered] := pop_page;
        buffered := buffered + 1;
        popping := false;
        undefine pop_list;
        undefine pop_page;
        pop_timer := 0;
      endif;
    endif;

    -- sample the cache read of stage 0 before the write-back
    if valid0 then
      early := cache[crossing0].pointers;
    else
      undefine early;
    endif;

    -- stage 1: take a page if the tail is full or absent, queue the record, write back
    stall := false;
    drop := false;
    if valid1 then
      v := read1;
      if v.count % SLOTS = 0 then
        if buffered > 0 then
          -- prefer a page whose bank is not held
          pick := 0;
          found := false;
          for k: 0..BUFFER-1 do
            if k < buffered & !found then
              if held != Bank(buffer[k]) + 1 then
                pick := k;
                found := true;
              endif;
            endif;
          endfor;
          p := buffer[pick];
          if queued[Bank(p)] = DEPTH then
            stall := true;
          else
            for k: 0..BUFFER-1 do
              if k >= pick & k + 1 < buffered then
                buffer[k] := buffer[k + 1];
              endif;
            endfor;
            undefine buffer[buffered - 1];
            buffered := buffered - 1;
            owner[p] := crossing1;
            if v.count = 0 then
              v.head := p;
              undefine v.before;
            else
              v.before := v.tail;
            endif;
            v.tail := p;
          endif;
        elsif popping then
          stall := true;
        elsif forall l: bank_t do ListSize(l) <= 1 endforall then
          drop := true;
        else
          stall := true;
        endif;
      elsif queued[Bank(v.tail)] = DEPTH then
        stall := true;
      endif;

      if !stall then
        if drop then
          v.full := true;
          cache[crossing1].dropped := cache[crossing1].dropped + 1;
        else
          w.page := v.tail;
          w.slot := v.count % SLOTS;
          if isundefined(v.before) then
            undefine w.link;
          else
            w.link := v.before;
          endif;
          w.data.crossing := crossing1;
          w.data.generation := cache[crossing1].generation;
          w.data.index := v.count;
          b := Bank(v.tail);
          queue[b][queued[b]] := w;
          queued[b] := queued[b] + 1;
          v.count := v.count + 1;
        endif;
        cache[crossing1].pointers := v;
      endif;
    endif;

    -- stage 0: read the cache, bypassing the write-back of the same crossing
    if !stall then
      bypass := valid1 & valid0;
      if bypass then
        bypass := crossing1 = crossing0;
      endif;
      valid1 := valid0;
      if valid0 then
        crossing1 := crossing0;
        if bypass then
          read1 := v;
        else
          read1 := early;
        endif;
      else
        undefine crossing1;
        undefine read1;
      endif;
      if input < CROSSINGS then
        valid0 := true;
        crossing0 := input;
        cache[input].taken := cache[input].taken + 1;
      else
        valid0 := false;
        undefine crossing0;
      endif;
    endif;

    -- issue a pop when the buffer has room and a list can spare a page
    if !popping & buffered < BUFFER then
      for l: bank_t do
        if !popping & ListSize(l) > 1 then
          found := false;
          for q: page_t do
            if free[l][q] & !found then
              free[l][q] := false;
              pop_page := q;
              found := true;
            endif;
          endfor;
          popping := true;
          pop_list := l;
          pop_timer := POP_CYCLES;
        endif;
      endfor;
    endif;

    -- close when every write of the crossing has been granted
    for x: crossing_t do
      if cache[x].closing & !Pending(x) then
        Close(x);
      endif;
    endfor;
  end;
endruleset;

invariant "every page has one owner"
  forall p: page_t do
    (owner[p] < CROSSINGS ? 1 : 0) + (free[0][p] ? 1 : 0) + (free[1][p] ? 1 : 0)
    + (exists k: 0..BUFFER-1 do k < buffered & buffer[k] = p endexists ? 1 : 0)
    + (popping & pop_page = p ? 1 : 0) = 1
  endforall;

invariant "cache tail and count agree"
  forall x: crossing_t do
    (cache[x].pointers.count = 0 -> isundefined(cache[x].pointers.tail))
    & (cache[x].pointers.count > SLOTS -> !isundefined(cache[x].pointers.before))
  endforall;

liveness "every crossing can close"
  forall x: crossing_t do !cache[x].closing endforall;
