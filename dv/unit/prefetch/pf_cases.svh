// Prefetcher unit test cases

int none[$];

// Lines first..last, upwards or downwards
function automatic void span(output int lines[$], input int first, input int last);
  lines.delete();
  if (first <= last) for (int i = first; i <= last; i++) lines.push_back(i);
  else for (int i = first; i >= last; i--) lines.push_back(i);
endfunction

// Next line of a core's stream of a page in the model
function automatic int next_of(int core, page_t page);
  for (int s = 0; s < PF_STREAMS_PER_CORE; s++) begin
    if (model.streams[core][s].valid && model.streams[core][s].page == page) begin
      return model.streams[core][s].next;
    end
  end
  return -PAGE_LINES;
endfunction

// -----------------------------------------------------------------------
// Training

task automatic test_confirm_up();
  begin_case("confirm_up", "streams confirmed upwards, degree and distance from last");
  for (int p = 0; p < NUM_PARTS; p++) write_ctrl(p, 1, 0, 2, 8);

  // Confirm, then walk with first uses and repeats
  train(0, pg(1), 10, none);
  train(0, pg(1), 11, '{12, 13});
  train(0, pg(1), 12, '{14, 15}, PF_EV_USE);
  train(0, pg(1), 13, '{16, 17});
  train(0, pg(1), 13, '{18, 19});
  train(0, pg(1), 13, '{20, 21});
  train(0, pg(1), 13, none);
  train(0, pg(1), 15, '{22, 23});

  // Other events of an unconfirmed stream move last
  train(1, pg(2), 30, none);
  train(1, pg(2), 32, none);
  train(1, pg(2), 33, '{34, 35});
  train(2, pg(3), 40, none);
  train(2, pg(3), 40, none);
  train(2, pg(3), 41, '{42, 43});

  // Fills never train
  send(make_event(PF_EV_FILL, 3, line_of(pg(4), 10), 3));
  send(make_event(PF_EV_FILL, 3, line_of(pg(4), 11), 3));
  train(3, pg(4), 12, none);
  train(3, pg(4), 13, '{14, 15});
  end_case();
endtask

task automatic test_confirm_down();
  begin_case("confirm_down", "streams confirmed downwards");
  write_ctrl(3, 1, 0, 3, 4);
  write_ctrl(4, 1, 0, 3, 4);
  train(3, pg(5), 40, none);
  train(3, pg(5), 39, '{38, 37, 36});
  train(3, pg(5), 38, '{35, 34});
  train(3, pg(5), 36, '{33, 32});
  train(3, pg(5), 30, '{29, 28, 27});

  // Confirm downwards after an event that only moved last
  train(4, pg(6), 20, none);
  train(4, pg(6), 25, none);
  train(4, pg(6), 24, '{23, 22, 21});
  train(4, pg(6), 21, '{20, 19, 18});
  end_case();
endtask

task automatic test_behind();
  begin_case("behind", "events behind last in confirmed streams");
  write_ctrl(4, 1, 0, 4, 4);

  // Upwards. Nothing is left to ask for within the distance, so the events
  // behind last must ask for nothing and leave the direction alone.
  train(4, pg(6), 10, none);
  train(4, pg(6), 11, '{12, 13, 14, 15});
  train(4, pg(6), 10, none);
  train(4, pg(6), 3, none);
  train(4, pg(6), 12, '{16});
  train(4, pg(6), 11, none);
  train(4, pg(6), 13, '{17});

  // Downwards
  train(4, pg(7), 50, none);
  train(4, pg(7), 49, '{48, 47, 46, 45});
  train(4, pg(7), 50, none);
  train(4, pg(7), 60, none);
  train(4, pg(7), 48, '{44});
  end_case();
endtask

task automatic test_behind_asks();
  begin_case("behind_asks", "an event behind last still asks within the distance");
  write_ctrl(1, 1, 0, 1, 8);
  train(1, pg(202), 10, none);
  train(1, pg(202), 11, '{12});
  train(1, pg(202), 5, '{13});
  train(1, pg(202), 6, '{14});
  train(1, pg(202), 3, '{15});

  // Downwards, up to the distance from last and no further
  write_ctrl(1, 1, 0, 3, 4);
  train(1, pg(203), 40, none);
  train(1, pg(203), 39, '{38, 37, 36});
  train(1, pg(203), 45, '{35});
  train(1, pg(203), 50, none);
  train(1, pg(203), 38, '{34});
  end_case();
endtask

task automatic test_page_end();
  begin_case("page_end", "no line past either end of a page");
  write_ctrl(5, 1, 0, 4, 32);
  write_ctrl(6, 1, 0, 4, 32);
  train(5, '1, 60, none);
  train(5, '1, 61, '{62, 63});
  train(5, '1, 62, none);
  train(5, '1, 63, none);
  train(5, '0, 3, none);
  train(5, '0, 2, '{1, 0});
  train(5, '0, 1, none);
  train(5, '0, 0, none);

  // Confirmed on the last line of each end
  train(6, pg(8), 62, none);
  train(6, pg(8), 63, none);
  train(6, pg(8), 63, none);
  train(6, pg(9), 1, none);
  train(6, pg(9), 0, none);
  train(6, pg(9), 0, none);
  end_case();
endtask

task automatic test_degree_distance();
  int steps[8] = '{1, 3, 1, 0, 6, 1, 2, 9};
  int lines[$];
  int seen[$];
  int count;
  begin_case("degree_distance", "every DEGREE with DISTANCE from 1 to 32");
  count = 0;
  for (int degree = 1; degree <= PF_DEGREE_MAX; degree++) begin
    for (int distance = 1; distance <= PF_DISTANCE_MAX; distance++) begin
      write_ctrl(6, 1, 0, degree, distance);
      for (int dir = 1; dir >= -1; dir -= 2) begin
        page_t page;
        int start, index;
        page  = pg(100 + count++);
        start = dir > 0 ? 0 : 63;

        // Confirming asks for the degree or the distance, whichever is less
        train(6, page, start, none);
        span(lines, start + 2 * dir, start + dir * (1 + (degree < distance ? degree : distance)));
        train(6, page, start + dir, lines);

        // Events at last ask for the rest of the distance, a degree at a time
        seen = model.asked;
        for (int n = 0; n < 40 && model.asked.size() != 0; n++) begin
          send(make_event(PF_EV_MISS, 6, line_of(page, start + dir), 6));
          if (model.asked.size() > degree) fail("testbench model asked for more than DEGREE");
          seen = {seen, model.asked};
        end
        span(lines, start + 2 * dir, start + dir * (1 + distance));
        if (!same(seen, lines)) fail($sformatf("testbench model asked for %0d lines at distance %0d",
                                          seen.size(), distance));

        // Walk on through the page, stepping past the next line
        index = start + dir;
        foreach (steps[s]) begin
          index += dir * steps[s];
          if (index == next_of(6, page)) index += dir;
          if (index >= 0 && index < PAGE_LINES) begin
            send(make_event(PF_EV_MISS, 6, line_of(page, index), 6));
          end
        end
      end
      settle();
    end
  end
  end_case();
endtask

task automatic test_next_jump();
  begin_case("next_jump", "next line moves forward when last passes it");
  write_ctrl(7, 1, 0, 1, 32);
  train(7, pg(10), 5, none);
  train(7, pg(10), 6, '{7});
  train(7, pg(10), 20, '{21});
  train(7, pg(10), 21, '{22});
  write_ctrl(7, 1, 0, 2, 32);
  train(7, pg(10), 30, '{31, 32});
  train(7, pg(11), 50, none);
  train(7, pg(11), 49, '{48, 47});
  train(7, pg(11), 40, '{39, 38});
  train(7, pg(11), 39, '{37, 36});
  end_case();
endtask

task automatic test_two_streams();
  begin_case("two_streams", "two streams per core, the older replaced");
  write_ctrl(0, 1, 0, 1, 32);
  write_ctrl(1, 1, 0, 1, 1);

  // A second page takes the unused stream
  train(0, pg(20), 10, none);
  train(0, pg(20), 11, '{12});
  train(0, pg(21), 20, none);
  train(0, pg(21), 21, '{22});
  train(0, pg(20), 12, '{13});
  train(0, pg(21), 22, '{23});
  train(0, pg(20), 13, '{14});
  train(0, pg(20), 14, '{15});

  // A third page replaces the older, pg(21)
  train(0, pg(22), 30, none);
  train(0, pg(20), 15, '{16});
  train(0, pg(21), 23, none);
  train(0, pg(21), 24, '{25});

  // pg(20) is now the older and goes, and its new stream asks for 16 again
  train(0, pg(22), 31, none);
  train(0, pg(20), 14, none);
  train(0, pg(20), 15, '{16});

  // An event behind last makes its stream the newest
  train(1, pg(23), 10, none);
  train(1, pg(23), 11, '{12});
  train(1, pg(24), 20, none);
  train(1, pg(24), 21, '{22});
  train(1, pg(23), 5, none);
  train(1, pg(25), 30, none);
  train(1, pg(23), 12, '{13});
  train(1, pg(24), 22, none);
  train(1, pg(24), 23, '{24});
  end_case();
endtask

task automatic test_other_core();
  begin_case("other_core", "streams of one core untouched by another core's events");
  for (int p = 0; p < NUM_PARTS; p++) write_ctrl(p, 1, 0, 1, 32);
  train(1, pg(30), 10, none);
  train(1, pg(30), 11, '{12});

  // Core 2 churns its own streams, also on the same page
  train(2, pg(31), 1, none);
  train(2, pg(31), 2, '{3});
  train(2, pg(32), 1, none);
  train(2, pg(33), 1, none);
  train(2, pg(30), 30, none);
  train(2, pg(30), 31, '{32});
  train(1, pg(30), 12, '{13});
  train(1, pg(30), 13, '{14});
  train(2, pg(30), 32, '{33});
  train(1, pg(30), 31, '{32});
  end_case();
endtask

// -----------------------------------------------------------------------
// Control

task automatic test_en_off();
  begin_case("en_off", "no training while EN is clear");

  // After reset every PF_CTRL is clear
  train(0, pg(40), 1, none);
  train(0, pg(40), 2, none);
  train(0, pg(40), 3, none);
  write_ctrl(0, 1, 0, 1, 32);
  train(0, pg(40), 4, none);
  train(0, pg(40), 5, '{6});

  // Clearing EN keeps the stream and trains on nothing
  write_ctrl(0, 0, 0, 1, 32);
  train(0, pg(40), 9, none);
  train(0, pg(41), 20, none);
  train(0, pg(41), 21, none);
  train(0, pg(42), 30, none);
  train(0, pg(42), 31, none);
  write_ctrl(0, 1, 0, 1, 32);
  train(0, pg(40), 6, '{7});
  train(0, pg(41), 22, none);
  train(0, pg(41), 23, '{24});

  // A clear EN is taken with any other fields
  write_ctrl(1, 0, 1, 0, 0);
  train(1, pg(43), 10, none);
  train(1, pg(43), 11, none);
  train(1, pg(43), 12, none);

  // EN of another partition does not train this core
  write_ctrl(2, 1, 0, 4, 32);
  train(3, pg(44), 1, none);
  train(3, pg(44), 2, none);
  end_case();
endtask

task automatic test_core_part();
  begin_case("core_part", "events run under the partition of CORE_PART");
  write_ctrl(1, 1, 0, 1, 32);
  write_ctrl(2, 1, 0, 3, 32);
  write_ctrl(3, 0, 0, 4, 32);
  set_core_part(5, 1);
  train(5, pg(50), 10, none);
  train(5, pg(50), 11, '{12});
  set_core_part(5, 2);
  train(5, pg(50), 12, '{13, 14, 15});
  set_core_part(5, 3);
  train(5, pg(50), 13, none);
  set_core_part(5, 1);
  train(5, pg(50), 13, '{16});

  // Events that name the partition of an earlier CORE_PART. The tag of
  // their lines is checked in the readings case.
  model.lenient_tag = 1;
  set_core_part(5, 2);
  train(5, pg(50), 14, '{17, 18, 19}, PF_EV_MISS, 1);
  set_core_part(5, 3);
  train(5, pg(50), 15, none, PF_EV_MISS, 2);
  set_core_part(5, 2);
  train(5, pg(50), 15, '{20, 21, 22}, PF_EV_MISS, 3);
  model.lenient_tag = 0;

  // A change of another core's partition
  set_core_part(6, 3);
  train(5, pg(50), 16, '{23, 24, 25});
  end_case();
endtask

// -----------------------------------------------------------------------
// Queues

// Four cores, each confirmed on a page of its own, then every bank gets an
// event every cycle for 13 cycles. Core b's events all lie in bank b, and
// each one that is taken asks for exactly the line after it, whatever was
// dropped before, so the taken events can be read off the queues. A line
// that comes later than the idle latency after an event's arrival shows
// that the event still waited then, which bounds the queue from above.
task automatic test_train_full();
  localparam int BURST = 13;
  pf_event_t list[$];
  int kept[NUM_BANKS][$];
  longint appear[NUM_BANKS][BURST];
  longint sent_at[BURST];
  longint calibrated[NUM_BANKS];
  int dropped, line, core, n, latency, waiting;
  begin_case("train_full", "events dropped from full training queues");
  write_ctrl(0, 1, 0, 1, 1);
  for (int c = 0; c < NUM_BANKS; c++) set_core_part(c, 0);
  for (int c = 0; c < NUM_BANKS; c++) begin
    train(c, pg(60 + c), 0, none);
    train(c, pg(60 + c), 1, '{2});
  end
  settle();

  // Latency of one event in an idle unit
  check_mode = CHECK_CAPTURE;
  captured.delete();
  for (int c = 0; c < NUM_BANKS; c++) begin
    calibrated[c] = cycle;
    train(c, pg(60 + c), 2, '{3});
  end
  idle(SETTLE_LIMIT);
  for (int b = 0; b < NUM_BANKS; b++) model.expected[b].delete();
  latency = 0;
  foreach (captured[i]) begin
    core = int'(captured[i].req.addr[LINE_ADDR_WIDTH-1:6]) - int'(pg(60));
    if (core < 0 || core >= NUM_BANKS || captured[i].req.addr[5:0] != 3) begin
      fail($sformatf("bank %0d gave line %s", captured[i].bank, show(captured[i].req.addr)));
    end else if (captured[i].at - calibrated[core] > latency) begin
      latency = int'(captured[i].at - calibrated[core]);
    end
  end
  if (captured.size() != NUM_BANKS) fail($sformatf("%0d lines of 4 came", captured.size()));
  $display("prefetch: [%0d] %s: %0d cycles from an event to its line in an idle unit", cycle,
           case_name, latency);

  captured.delete();
  for (int k = 0; k < BURST; k++) begin
    list.delete();
    for (int c = 0; c < NUM_BANKS; c++) begin
      list.push_back(make_event(PF_EV_MISS, c, line_of(pg(60 + c), 8 + c + 4 * k), 0));
    end
    sent_at[k] = cycle;
    drive_events(list, 0);
  end
  idle(SETTLE_LIMIT);
  check_mode = CHECK_EXACT;

  // Attribute each line to its event
  foreach (captured[i]) begin
    pf_req_t req;
    req  = captured[i].req;
    line = int'(req.addr[5:0]);
    core = int'(req.addr[LINE_ADDR_WIDTH-1:6]) - int'(pg(60));
    n    = (line - 9 - core) / 4;
    if (core < 0 || core >= NUM_BANKS || line < 9 + core || (line - 9 - core) % 4 != 0 ||
        n >= BURST) begin
      fail($sformatf("bank %0d gave line %s, which no event of the burst asks for",
                     captured[i].bank, show(req.addr)));
    end else begin
      if (req.part != 0) fail($sformatf("line %s tagged %0d", show(req.addr), req.part));
      if (kept[core].size() != 0 && kept[core][$] >= n) begin
        fail($sformatf("line %s repeated or out of order", show(req.addr)));
      end
      kept[core].push_back(n);
      appear[core][n] = captured[i].at;
    end
  end

  // The first four events of each bank always fit, and no event fits
  // behind four that still wait
  dropped = 0;
  for (int c = 0; c < NUM_BANKS; c++) begin
    for (int k = 0; k < PF_TRAIN_DEPTH; k++) begin
      bit found;
      found = 0;
      foreach (kept[c][i]) if (kept[c][i] == k) found = 1;
      if (!found) fail($sformatf("event %0d of bank %0d was dropped", k, c));
    end
    foreach (kept[c][i]) begin
      waiting = 0;
      for (int j = 0; j < i; j++) begin
        if (appear[c][kept[c][j]] - latency > sent_at[kept[c][i]] + 1) waiting++;
      end
      if (waiting >= PF_TRAIN_DEPTH) begin
        fail($sformatf("event %0d of bank %0d was kept while %0d events waited", kept[c][i], c,
                       waiting));
      end
    end
    dropped += BURST - kept[c].size();
    $display("prefetch: [%0d] %s: bank %0d took %0d of %0d events", cycle, case_name, c,
             kept[c].size(), BURST);
  end
  if (dropped == 0) begin
    fail("no event was dropped, so no training queue was full and the drop was not exercised");
  end

  // Every stream still works. The model missed the burst, and its streams
  // still ask for the line after last.
  for (int c = 0; c < NUM_BANKS; c++) train(c, pg(60 + c), 62, '{63});
  end_case();
endtask

// Fills are not training events. Every bank carries a fill in each cycle
// between training events that come every eighth cycle, and no training
// event may be lost.
task automatic test_fills_beside_training();
  pf_event_t list[$];
  begin_case("fills_beside_training", "fills take no place in the training queues");
  write_ctrl(0, 1, 0, 1, 1);
  write_ctrl(1, 1, 1, 4, 32);
  for (int c = 0; c < NUM_BANKS; c++) set_core_part(c, 0);
  for (int c = 0; c < NUM_BANKS; c++) begin
    train(c, pg(64 + c), 0, none);
    train(c, pg(64 + c), 1, '{2});
  end
  for (int k = 0; k < 13 * 8; k++) begin
    list.delete();
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (k % 8 == 0) begin
        list.push_back(make_event(PF_EV_MISS, b, line_of(pg(64 + b), 8 + b + k / 2), 0));
      end else begin
        list.push_back(make_event(PF_EV_FILL, 0, {PAGE_WIDTH'($urandom), 4'($urandom), 2'(b)},
                                  1));
      end
    end
    drive_events(list, 1);
  end
  idle(4);
  expect_cur(1, 32 >> ((13 * 8 - 13) * NUM_BANKS / PF_WINDOW_FILLS));
  end_case();
endtask

task automatic test_queue_full();
  int lines[$];
  begin_case("queue_full", "lines dropped from full prefetch queues");
  write_ctrl(0, 1, 0, 4, 32);

  // Four lines wait in every queue, and eight more are dropped
  take_all(0);
  train(0, pg(70), 0, none);
  for (int k = 0; k < 6; k++) begin
    span(lines, 2 + 4 * k, 5 + 4 * k);
    train(0, pg(70), 1, lines);
  end
  if (model.dropped != 8) fail($sformatf("testbench model dropped %0d lines", model.dropped));
  idle(SETTLE_LIMIT);
  for (int b = 0; b < NUM_BANKS; b++) begin
    if (pf_valid[b] !== 1'b1 || pf[b].addr != model.expected[b][0].addr) begin
      fail($sformatf("bank %0d head is not line %s", b, show(model.expected[b][0].addr)));
    end
  end
  take_all(100);
  settle();

  // The stream moved past the dropped lines
  train(0, pg(70), 1, '{26, 27, 28, 29});
  settle();

  // Only the queue of bank 0 is held
  take_percent[0] = 0;
  train(0, pg(71), 0, none);
  for (int k = 0; k < 5; k++) begin
    span(lines, 2 + 4 * k, 5 + 4 * k);
    train(0, pg(71), 1, lines);
  end
  if (model.dropped != 9) fail($sformatf("testbench model dropped %0d lines", model.dropped));
  idle(SETTLE_LIMIT);
  take_percent[0] = 100;
  end_case();
endtask

// -----------------------------------------------------------------------
// Throttle

// Fills and first uses of one partition, four events a cycle, uses first.
// First uses come from cores whose partition, 7, has EN clear, on a new
// page each, so that they train on nothing.
task automatic count_events(int p, int fills, int uses);
  pf_event_t list[$];
  while (fills + uses > 0) begin
    list.delete();
    for (int b = 0; b < NUM_BANKS && fills + uses > 0; b++) begin
      line_addr_t addr;
      addr = {PAGE_WIDTH'($urandom), 4'($urandom), 2'(b)};
      if (uses > 0) begin
        list.push_back(make_event(PF_EV_USE, 4 + b, addr, p));
        uses--;
      end else begin
        list.push_back(make_event(PF_EV_FILL, 0, addr, p));
        fills--;
      end
    end
    drive_events(list, 0);
  end
  idle(4);
endtask

task automatic window(int p, int uses, int distance);
  count_events(p, PF_WINDOW_FILLS, uses);
  expect_cur(p, distance);
endtask

task automatic throttle_setup(string name, string what);
  begin_case(name, what);
  for (int c = 4; c < NUM_CORES; c++) set_core_part(c, 7);
  for (int p = 0; p < 4; p++) write_ctrl(p, 1, 1, 4, 32);
endtask

task automatic test_throttle_halve();
  throttle_setup("throttle_halve", "distance halved below 64 first uses, doubled from 192");
  window(0, 0, 16);
  window(0, 63, 8);
  window(0, 64, 8);
  window(0, 191, 8);
  window(0, 192, 16);
  window(0, 255, 32);
  count_events(0, 255, 0);
  expect_cur(0, 32);
  count_events(0, 1, 0);
  expect_cur(0, 16);
  expect_cur(1, 32);
  end_case();
endtask

task automatic test_throttle_floor_ceiling();
  throttle_setup("throttle_floor_ceiling", "distance held between 1 and DISTANCE");
  window(1, 0, 16);
  window(1, 0, 8);
  window(1, 0, 4);
  window(1, 0, 2);
  window(1, 0, 1);
  window(1, 0, 1);
  window(1, 200, 2);
  window(1, 200, 4);
  window(1, 200, 8);
  window(1, 200, 16);
  window(1, 200, 32);
  window(1, 200, 32);
  end_case();
endtask

task automatic test_throttle_distance();
  throttle_setup("throttle_distance", "streams ask no further than the distance in use");
  window(0, 0, 16);
  window(0, 0, 8);
  window(0, 0, 4);
  window(0, 0, 2);
  train(0, pg(80), 10, none);
  train(0, pg(80), 11, '{12, 13});
  train(0, pg(80), 11, none);
  window(0, 0, 1);
  train(0, pg(80), 12, none);
  train(0, pg(80), 13, '{14});
  window(0, 192, 2);
  train(0, pg(80), 13, '{15});
  write_ctrl(0, 1, 1, 4, 32);
  train(0, pg(80), 13, '{16, 17, 18, 19});
  end_case();
endtask

task automatic test_throttle_write();
  throttle_setup("throttle_write", "a PF_CTRL write restarts the distance and the window");
  window(2, 0, 16);
  count_events(2, 200, 0);
  write_ctrl(2, 1, 1, 4, 32);
  expect_cur(2, 32);
  count_events(2, 255, 0);
  expect_cur(2, 32);
  count_events(2, 1, 0);
  expect_cur(2, 16);

  // The first uses restart too
  count_events(2, 0, 150);
  write_ctrl(2, 1, 1, 4, 32);
  window(2, 50, 16);

  // A new DISTANCE
  write_ctrl(2, 1, 1, 4, 12);
  expect_cur(2, 12);
  window(2, 0, 6);
  write_ctrl(2, 1, 1, 2, 20);
  expect_cur(2, 20);
  end_case();
endtask

task automatic test_throttle_adapt_clear();
  throttle_setup("throttle_adapt_clear", "ADAPT clear keeps DISTANCE");
  write_ctrl(3, 1, 0, 4, 16);
  expect_cur(3, 16);
  count_events(3, 2 * PF_WINDOW_FILLS, 0);
  expect_cur(3, 16);
  count_events(3, PF_WINDOW_FILLS, 250);
  expect_cur(3, 16);
  write_ctrl(3, 1, 1, 4, 16);
  count_events(3, 255, 0);
  expect_cur(3, 16);
  count_events(3, 1, 0);
  expect_cur(3, 8);
  write_ctrl(3, 1, 0, 4, 16);
  expect_cur(3, 16);
  count_events(3, PF_WINDOW_FILLS, 0);
  expect_cur(3, 16);
  end_case();
endtask

// First uses from four banks in one cycle also fill the training queues,
// which must not lose them for the throttle
task automatic test_throttle_four_banks();
  pf_event_t list[$];
  throttle_setup("throttle_four_banks", "events of four banks in one cycle all counted");
  for (int c = 4; c < NUM_CORES; c++) set_core_part(c, 6);
  write_ctrl(6, 1, 0, 4, 32);

  // Four partitions in each cycle
  for (int k = 0; k < PF_WINDOW_FILLS; k++) begin
    list.delete();
    for (int b = 0; b < NUM_BANKS; b++) begin
      list.push_back(make_event(PF_EV_FILL, 0, {PAGE_WIDTH'($urandom), 4'($urandom), 2'(b)}, b));
    end
    drive_events(list, 0);
  end
  idle(4);
  for (int p = 0; p < 4; p++) expect_cur(p, 16);

  // One partition, four first uses or four fills in each cycle
  count_events(1, 0, PF_WINDOW_HIGH);
  count_events(1, PF_WINDOW_FILLS, 0);
  expect_cur(1, 32);
  count_events(1, 0, PF_WINDOW_LOW - 1);
  count_events(1, PF_WINDOW_FILLS, 0);
  expect_cur(1, 16);
  end_case();
endtask

// -----------------------------------------------------------------------
// Random traffic

typedef struct {
  page_t  pages[2];
  int     count;
  int     index[2];
  int     dir[2];
  int     left;
  longint idle_until;
} walker_t;

walker_t walkers       [NUM_CORES];
int      page_serial;
int      fire_percent;
int      fill_percent;
int      use_percent;
int      hot_part;
bit      core_active   [NUM_CORES];
longint  events_sent;

// Ordered traffic: the model trains on every event, so each core's events
// are spaced, nothing is held, and no window ends near a training event of
// its partition
localparam int ORDER_GAP = 16;
localparam int WINDOW_MARGIN = 16;
bit      ordered;
longint  last_train    [NUM_PARTS];
longint  window_block  [NUM_PARTS];
page_t   shared_pages  [16];
page_t   old_pages     [NUM_CORES][$];

function automatic page_t fresh_page(int core);
  page_serial++;
  return {4'($urandom), 3'(core), 21'(page_serial)};
endfunction

// Pages of an episode. Ordered traffic also goes back to earlier pages of
// the core and to pages that every core shares.
function automatic page_t episode_page(int core);
  int r;
  r = $urandom_range(9);
  if (ordered && r < 3) return shared_pages[$urandom_range(15)];
  if (ordered && r < 5 && old_pages[core].size() != 0) begin
    return old_pages[core][$urandom_range(old_pages[core].size() - 1)];
  end
  old_pages[core].push_back(fresh_page(core));
  if (old_pages[core].size() > 6) void'(old_pages[core].pop_front());
  return old_pages[core][$];
endfunction

function automatic void new_episode(int core, longint start);
  walker_t w;
  w.count = $urandom_range(2, 1);
  for (int k = 0; k < 2; k++) begin
    w.pages[k] = episode_page(core);
    case ($urandom_range(3))
      0: w.index[k] = $urandom_range(5);
      1: w.index[k] = $urandom_range(63, 58);
      default: w.index[k] = $urandom_range(63);
    endcase
    w.dir[k] = $urandom_range(1) ? 1 : -1;
  end
  w.left = $urandom_range(80, 6);
  w.idle_until = start;
  walkers[core] = w;
endfunction

// Partition of a fill or first use, half of them in the phase's hot one
function automatic int random_part();
  return $urandom_range(1) ? hot_part : $urandom_range(NUM_PARTS - 1);
endfunction

// One cycle of random traffic: training events of the active cores, one
// per bank, then fills on the free banks. No first use shares a cycle with
// the fill that ends a window of its partition, and no fill follows that
// fill in its cycle, so the order within a cycle cannot matter.
task automatic random_cycle();
  pf_event_t list[$];
  logic [NUM_BANKS-1:0] used;
  int order[$];
  int fills[NUM_PARTS];
  int uses[NUM_PARTS];
  used = '0;
  for (int c = 0; c < NUM_CORES; c++) order.push_back(c);
  order.shuffle();
  foreach (order[i]) begin
    int c, k, index, dir, r, p;
    line_addr_t addr;
    pf_event_t ev;
    c = order[i];
    if (!core_active[c] || cycle < walkers[c].idle_until) continue;
    if ($urandom_range(99) >= fire_percent) continue;
    k = $urandom_range(walkers[c].count - 1);
    index = walkers[c].index[k];
    dir = walkers[c].dir[k];
    r = $urandom_range(99);
    if (r < 60) index += dir;
    else if (r < 70) index += dir * $urandom_range(6, 2);
    else if (r < 80) index -= dir * $urandom_range(3, 1);
    else if (r < 86) index = $urandom_range(63);
    else if (r < 92) begin
      dir = -dir;
      index += dir;
    end
    if (index < 0 || index >= PAGE_LINES || walkers[c].left == 0) begin
      new_episode(c, cycle + EPISODE_GAP + $urandom_range(32));
      continue;
    end
    addr = line_of(walkers[c].pages[k], index);
    if (used[bank_of(addr)]) continue;
    if ($urandom_range(99) < use_percent) ev = make_event(PF_EV_USE, c, addr, random_part());
    else ev = make_event(PF_EV_MISS, c, addr, int'(model.core_part[c]));
    if (ordered) begin
      p = int'(model.core_part[c]);
      if (cycle < window_block[p]) continue;
      last_train[p] = cycle;
      walkers[c].idle_until = cycle + ORDER_GAP + $urandom_range(16);
    end
    used[bank_of(addr)] = 1'b1;
    walkers[c].index[k] = index;
    walkers[c].dir[k] = dir;
    walkers[c].left--;
    list.push_back(ev);
  end
  for (int b = 0; b < NUM_BANKS; b++) begin
    if (!used[b] && $urandom_range(99) < fill_percent) begin
      list.push_back(make_event(PF_EV_FILL, 0, {PAGE_WIDTH'($urandom), 4'($urandom), 2'(b)},
                                random_part()));
    end
  end

  // Keep the end of a window alone in its cycle
  for (int p = 0; p < NUM_PARTS; p++) begin
    fills[p] = 0;
    uses[p]  = 0;
  end
  foreach (list[i]) begin
    if (list[i].kind == PF_EV_FILL) fills[list[i].part]++;
    if (list[i].kind == PF_EV_USE) uses[list[i].part]++;
  end
  for (int p = 0; p < NUM_PARTS; p++) begin
    int room;
    room = PF_WINDOW_FILLS - model.fills[p];
    if (model.ctrl[p].adapt && fills[p] >= room) begin
      int keep;
      keep = uses[p] > 0 || (ordered && cycle - last_train[p] <= WINDOW_MARGIN) ? room - 1 : room;
      if (ordered && keep == room) window_block[p] = cycle + WINDOW_MARGIN;
      for (int i = list.size() - 1; i >= 0; i--) begin
        if (list[i].kind == PF_EV_FILL && int'(list[i].part) == p) begin
          if (keep > 0) keep--;
          else list.delete(i);
        end
      end
    end
  end
  events_sent += list.size();
  drive_events(list, ordered);
endtask

// Rewrite some partitions, so that the others' windows run on
task automatic random_config(bit all);
  for (int p = 0; p < NUM_PARTS; p++) begin
    bit adapt;
    if (!all && $urandom_range(99) < 60) continue;
    adapt = $urandom_range(99) < 60;
    write_ctrl(p, $urandom_range(99) < 85, adapt, $urandom_range(4, 1),
               adapt ? 1 << $urandom_range(5) : $urandom_range(32, 1));
  end
  for (int c = 0; c < NUM_CORES; c++) begin
    core_part[c] = part_t'($urandom_range(NUM_PARTS - 1));
    model.core_part[c] = core_part[c];
  end
  idle(4);
  for (int c = 0; c < NUM_CORES; c++) new_episode(c, cycle);
endtask

task automatic random_phase();
  for (int b = 0; b < NUM_BANKS; b++) begin
    case ($urandom_range(5))
      0: take_percent[b] = 0;
      1: take_percent[b] = 5;
      2: take_percent[b] = 30;
      3: take_percent[b] = 70;
      default: take_percent[b] = 100;
    endcase
  end
  case ($urandom_range(4))
    0: fire_percent = 3;
    1: fire_percent = 10;
    2: fire_percent = 30;
    3: fire_percent = 60;
    default: fire_percent = 100;
  endcase
  fill_percent = $urandom_range(3) * 20;
  use_percent = $urandom_range(4) * 20;
  hot_part = $urandom_range(NUM_PARTS - 1);
  if (ordered) take_all(100);
endtask

// Stop the traffic, let the queues empty and compare every CUR_DISTANCE
task automatic quiet_check();
  int waited;
  fire_percent = 0;
  fill_percent = 0;
  take_all(100);
  waited = 0;
  while ((pf_valid != '0 || model.cur_pending() != 0) && waited < SETTLE_LIMIT) begin
    random_cycle();
    waited++;
  end
  if (pf_valid != '0) fail($sformatf("queues still hold lines, %b", pf_valid));
  settle();
endtask

// Assert reset in a cycle that carries events, which the unit must ignore
task automatic cut_by_reset();
  rst_n = 1'b0;
  random_cycle();
  model.reset();
  loose_reset();
  ctrl = '0;
  core_part = '0;
  idle(2);
  rst_n = 1'b1;
  idle(2);
endtask

task automatic random_traffic(longint cycles, bit with_reset);
  longint stop, next_phase, next_config, reset_at;
  stop = cycle + cycles;
  next_phase = cycle;
  next_config = cycle + $urandom_range(6000, 3000);
  reset_at = with_reset ? cycle + $urandom_range(cycles * 3 / 4, cycles / 4) : stop + 1;
  while (cycle < stop) begin
    if (cycle >= next_phase) begin
      random_phase();
      next_phase = cycle + $urandom_range(500, 100);
    end
    if (cycle >= next_config) begin
      quiet_check();
      random_config(0);
      next_config = cycle + $urandom_range(6000, 3000);
    end
    if (cycle >= reset_at) begin
      $display("prefetch: [%0d] %s: reset under traffic", cycle, case_name);
      reset_at = stop + 1;
      cut_by_reset();
      random_config(1);
      continue;
    end
    random_cycle();
  end
endtask

task automatic test_random();
  longint cycles, lines_before;
  int halvings, doublings;
  if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 60000;
  begin_case("random", "random traffic with held queues, loose checks");
  check_mode = CHECK_LOOSE;
  events_sent = 0;
  lines_before = lines_taken;
  for (int c = 0; c < NUM_CORES; c++) core_active[c] = 1;
  random_config(1);
  random_traffic(cycles, 1);
  quiet_check();
  halvings = 0;
  doublings = 0;
  for (int p = 0; p < NUM_PARTS; p++) begin
    halvings += model.halvings[p];
    doublings += model.doublings[p];
  end
  $display("prefetch: [%0d] %s: %0d events, %0d lines taken, %0d halvings, %0d doublings",
           cycle, case_name, events_sent, lines_taken - lines_before, halvings, doublings);
  if (lines_taken == lines_before) fail("no line was asked for");
  end_case();
endtask

// The model follows every line, in any order across the cores in each
// bank's queue
task automatic test_ordered();
  longint cycles, lines_before, behind_before;
  if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 60000;
  begin_case("ordered", "spaced random traffic that the model follows line by line");
  ordered = 1;
  any_order = 1;
  model.no_drop = 1;
  model.lenient_tag = 1;
  events_sent = 0;
  lines_before = lines_taken;
  behind_before = model.behind_asks;
  for (int p = 0; p < NUM_PARTS; p++) begin
    last_train[p] = -WINDOW_MARGIN - 1;
    window_block[p] = 0;
  end
  foreach (shared_pages[i]) shared_pages[i] = {4'hF, 3'($urandom), 21'(i)};
  for (int c = 0; c < NUM_CORES; c++) core_active[c] = 1;
  random_config(1);
  random_traffic(cycles, 1);
  quiet_check();
  $display("prefetch: [%0d] %s: %0d events, %0d lines taken, %0d events behind last asked",
           cycle, case_name, events_sent, lines_taken - lines_before,
           model.behind_asks - behind_before);
  if (lines_taken == lines_before) fail("no line was asked for");
  if (model.behind_asks == behind_before) fail("no event behind last asked for a line");
  end_case();
  ordered = 0;
endtask

// -----------------------------------------------------------------------
// Reset

task automatic test_reset_traffic();
  longint lines_before;
  begin_case("reset_traffic", "reset in the middle of traffic");
  for (int p = 0; p < NUM_PARTS; p++) write_ctrl(p, 1, 1, 4, 32);
  train(0, pg(90), 10, none);
  train(0, pg(90), 11, '{12, 13, 14, 15});
  count_events(0, 200, 0);
  settle();

  // Random traffic of the other cores with held queues, cut by reset
  check_mode = CHECK_LOOSE;
  loose_reset();
  events_sent = 0;
  core_active[0] = 0;
  for (int c = 1; c < NUM_CORES; c++) begin
    core_active[c] = 1;
    new_episode(c, cycle);
  end
  fire_percent = 60;
  fill_percent = 20;
  use_percent = 20;
  take_all(20);
  lines_before = lines_taken;
  repeat (600) random_cycle();
  take_all(0);
  repeat (60) random_cycle();
  $display("prefetch: [%0d] %s: %0d lines taken before reset, queues %b", cycle, case_name,
           lines_taken - lines_before, pf_valid);
  if (pf_valid == '0) fail("the queues were empty at reset");
  cut_by_reset();

  // Streams, queues and windows start again
  check_mode = CHECK_EXACT;
  take_all(100);
  for (int c = 0; c < NUM_CORES; c++) begin
    core_part[c] = part_t'(c);
    model.core_part[c] = part_t'(c);
  end
  write_ctrl(0, 1, 1, 4, 32);
  train(0, pg(90), 12, none);
  train(0, pg(90), 13, '{14, 15, 16, 17});
  count_events(0, 56, 0);
  expect_cur(0, 32);
  count_events(0, 200, 0);
  expect_cur(0, 16);
  end_case();
endtask

// -----------------------------------------------------------------------
// Readings of the specification that it leaves open

task automatic test_readings();
  begin_case("readings_tag", "lines tagged with the CORE_PART partition");
  write_ctrl(2, 1, 0, 1, 32);
  write_ctrl(5, 1, 0, 1, 32);
  set_core_part(3, 2);
  train(3, pg(200), 10, none, PF_EV_MISS, 5);
  train(3, pg(200), 11, '{12}, PF_EV_MISS, 5);
  train(3, pg(200), 12, '{13}, PF_EV_USE, 6);
  end_case();

  begin_case("readings_next_at_last", "a next line equal to last moves past it");
  write_ctrl(0, 1, 0, 2, 2);
  train(0, pg(201), 10, none);
  train(0, pg(201), 11, '{12, 13});
  train(0, pg(201), 14, '{15, 16});
  end_case();

  throttle_setup("readings_halve_odd", "an odd distance is halved down, doubling stops at DISTANCE");
  write_ctrl(0, 1, 1, 4, 24);
  window(0, 0, 12);
  window(0, 0, 6);
  window(0, 0, 3);
  window(0, 0, 1);
  window(0, 200, 2);
  window(0, 200, 4);
  window(0, 200, 8);
  window(0, 200, 16);
  window(0, 200, 24);
  write_ctrl(1, 1, 1, 4, 5);
  window(1, 0, 2);
  end_case();

  throttle_setup("readings_window_carry", "fills after the 256th in its cycle open the next window");
  count_events(0, 1, 0);
  count_events(0, PF_WINDOW_FILLS, 0);
  expect_cur(0, 16);
  count_events(0, PF_WINDOW_FILLS - 1, 0);
  expect_cur(0, 8);
  end_case();

  throttle_setup("readings_adapt_without_en", "ADAPT counts while EN is clear");
  write_ctrl(0, 0, 1, 4, 16);
  window(0, 0, 8);
  end_case();

  begin_case("readings_distance_as_written", "a write with EN clear sets CUR_DISTANCE as written");
  write_ctrl(0, 0, 0, 0, 40);
  expect_cur(0, 40);
  write_ctrl(0, 0, 0, 0, 0);
  expect_cur(0, 0);
  end_case();
endtask
