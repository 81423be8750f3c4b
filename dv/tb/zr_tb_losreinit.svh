// Loss of signal right after a Y reinit, included in zr_tb_top

// Monitor settings of the test: 64-beat blocks, a hold-off of 256 beats,
// loss of signal after 8 low beats and its release after 32 high ones
localparam int LOSR_BLK = 6;
localparam int LOSR_HOLD = 256;
localparam int LOSR_ON = 8;
localparam int LOSR_OFF = 32;

// Beats without light in each pass, and the cycles of the reinit engine
localparam int LOSR_DARK = 64;
localparam int LOSR_WRITE = 63;
localparam int LOSR_LOOP = 15;
localparam int LOSR_MOVE = 40;
localparam int LOSR_RING = 1024;
localparam int LOSR_WAIT = 3000;
localparam int LOSR_FIRST_WAIT = 6000;

// Cycles from the first dark beat on the ADC port to the first reacq beat on
// csr_sb: zr_fe latency, the run of low beats, one cycle for the decision
// and two for zr_csr
localparam int LOSR_REACQ_LAT = ZR_LAT_FE + LOSR_ON + 2;

// Cycles from a reacq beat on csr_sb to its write at the end of a cycle in zr_upd
localparam int LOSR_TAP_LAT = ZR_LAT_FE + ZR_LAT_TR + ZR_LAT_WIN - ZR_LAT_DIST - 1;

// Tap register and reinit engine of the last cycles, by cycle
bit [ZR_TAPBUS_W-1:0] losr_taps[LOSR_RING];
int losr_ep[LOSR_RING];
bit losr_busy[LOSR_RING];
bit losr_done[LOSR_RING];
bit losr_reacq[LOSR_RING];
longint losr_requests[$];
longint losr_reacq_first = -1;
longint losr_reacq_last = -1;
bit losr_reacq_watch = 1'b0;

always @(negedge clk) begin : losr_monitor
  int slot;
  if (!rst_n) begin
    losr_requests.delete();
  end else begin
    slot = int'(now() % LOSR_RING);
    losr_taps[slot] = dut.upd_taps;
    losr_ep[slot] = int'(dut.upd_taps_ep);
    losr_busy[slot] = dut.upd_reinit_busy;
    losr_done[slot] = dut.upd_reinit_done;
    losr_reacq[slot] = dut.csr_sb[ZR_SB_VLD] && dut.csr_sb[ZR_SB_REACQ];
    if (dut.mon_sing_req) losr_requests.push_back(now());
    if (losr_reacq_watch && losr_reacq[slot]) begin
      if (losr_reacq_first < 0) losr_reacq_first = now();
      losr_reacq_last = now();
    end
  end
end

// Filters X and Y of a tap set, each 42 coefficients
function automatic bit [ZR_TAPBUS_W/2-1:0] losr_x_part(bit [ZR_TAPBUS_W-1:0] taps);
  return taps[ZR_TAPBUS_W/2-1:0];
endfunction

function automatic bit [ZR_TAPBUS_W/2-1:0] losr_y_part(bit [ZR_TAPBUS_W-1:0] taps);
  return taps[ZR_TAPBUS_W-1:ZR_TAPBUS_W/2];
endfunction

// Event counts read before each request
longint losr_sing_before;
longint losr_los_before;
longint losr_reacq_before;

// Read the counts, then wait for the singularity request through the SING interrupt
task automatic losr_wait_request(string tag, output longint request);
  longint rise;
  mon_read_cnt64(12'(ZR_CNT_SING_LO), losr_sing_before);
  mon_read_cnt64(12'(ZR_CNT_LOS_LO), losr_los_before);
  mon_read_cnt64(12'(ZR_CNT_REACQ_LO), losr_reacq_before);
  mon_wait_irq(ZR_INT_SING, LOSR_WAIT, tag, rise);
  request = (rise < 0) ? -1 : rise - 2;
  if (request >= 0 && (losr_requests.size() == 0 || losr_requests[$] != request))
    fail($sformatf("%s: SING interrupt at cycle %0d, but mon_sing_req was not high at %0d", tag,
                   rise, request));
endtask

// One pass: the first reacq beat of a loss of signal is written into the tap
// register at request + lag, then the light returns
task automatic losr_pass(string tag, longint request, int lag, bit [ZR_TAPBUS_W-1:0] start_set,
                         inout int reacq_lat);
  longint dark;
  longint write;
  longint last_write;
  longint value;
  longint moved;
  int slot;
  int prev;
  int steps;
  int bad;
  bit cancel;
  bit busy;
  bit done;
  string first;
  bit [31:0] status;

  // drop the light so that the first reacq beat is written at request + lag
  dark = request + lag - LOSR_TAP_LAT - reacq_lat;
  if (dark <= now()) begin
    fail($sformatf("%s: cycle %0d has passed, now %0d", tag, dark, now()));
    return;
  end
  losr_reacq_first = -1;
  losr_reacq_watch = 1'b1;
  run_until(dark);
  tb_chan_set_los(1);
  run(LOSR_REACQ_LAT + 8);
  if (losr_reacq_first < 0) begin
    fail($sformatf("%s: no reacq beat on csr_sb %0d cycles after the light went", tag,
                   LOSR_REACQ_LAT + 8));
    tb_chan_set_los(0);
    return;
  end
  // The first dark beat can still hold a sample of the light in the skew
  // filter of zr_fe, so the latency is taken from this pass for the next.
  if (losr_reacq_first - dark != reacq_lat)
    $display("%s: first reacq beat %0d cycles after the first dark beat, %0d expected, taken for the next passes",
             tag, losr_reacq_first - dark, reacq_lat);
  reacq_lat = int'(losr_reacq_first - dark);
  write = losr_reacq_first + LOSR_TAP_LAT;
  cancel = write <= request + LOSR_WRITE;
  $display("%s: request at cycle %0d, first dark beat at %0d, first reacq beat at %0d, written at request +%0d (%s)",
           tag, request, dark, losr_reacq_first, write - request,
           review_pick(cancel, "the reinit must be cancelled", "after the reinit write"));

  // hold the loss, the ladder in CMA
  run(LOSR_DARK / 2);
  host.read(12'(ZR_STATUS), status);
  if ((status & ZR_STATUS_LOS) == 0 || (status & ZR_STATUS_RDE) != 0)
    fail($sformatf("%s: STATUS 0x%08h during the loss, LOS expected and RDE not", tag, status));
  run_until(dark + LOSR_DARK);
  tb_chan_set_los(0);

  // wait for the release and the last reacq beat
  while (now() - losr_reacq_last < 8 && now() < dark + LOSR_DARK + 4 * LOSR_OFF + 100) run(1);
  losr_reacq_watch = 1'b0;
  last_write = losr_reacq_last + LOSR_TAP_LAT;
  run_until(last_write + LOSR_MOVE + 1);
  if (last_write + LOSR_MOVE + 2 - request > LOSR_RING) begin
    fail($sformatf("%s: the pass outran the log of %0d cycles", tag, LOSR_RING));
    return;
  end
  $display("%s: light back at cycle %0d, last reacq beat at %0d, written at %0d", tag,
           dark + LOSR_DARK, losr_reacq_last, last_write);

  // a reacq beat on every beat of the loss
  bad = 0;
  for (longint c = losr_reacq_first; c <= losr_reacq_last; c++)
    if (!losr_reacq[c%LOSR_RING]) bad++;
  if (bad != 0) fail($sformatf("%s: %0d beats of the loss without reacq on csr_sb", tag, bad));

  // the engine runs from the request to the write or the cancel
  bad = 0;
  first = "";
  for (longint c = request + 1; c <= last_write + LOSR_MOVE; c++) begin
    slot = int'(c % LOSR_RING);
    busy = c <= (cancel ? write : request + LOSR_WRITE);
    done = !cancel && c == request + LOSR_WRITE + 1;
    if (losr_busy[slot] != busy || losr_done[slot] != done) begin
      bad++;
      if (first == "")
        first = $sformatf("request +%0d: busy %0d done %0d, expected %0d and %0d", c - request,
                          losr_busy[slot], losr_done[slot], busy, done);
    end
  end
  if (bad != 0)
    fail($sformatf(
         "%s: upd_reinit_busy or upd_reinit_done wrong in %0d cycles (busy to %s, done %s), first at %s",
         tag,
         bad,
         review_pick(cancel, "the reacq write", "request +63"),
         review_pick(cancel, "never", "at request +64"),
         first
         ));

  // a completed reinit writes the Y filters and keeps the X filters
  if (!cancel) begin
    slot = int'((request + LOSR_WRITE + 1) % LOSR_RING);
    prev = int'((request + LOSR_WRITE) % LOSR_RING);
    if (losr_x_part(losr_taps[slot]) != losr_x_part(losr_taps[prev]))
      fail($sformatf("%s: the reinit write changed the X filters", tag));
    if (losr_y_part(losr_taps[slot]) == losr_y_part(losr_taps[prev]))
      fail($sformatf("%s: the reinit write left the Y filters as they were", tag));
    if (losr_ep[slot] != (losr_ep[prev] + 1) % (1 << ZR_EPOCH_W))
      fail($sformatf("%s: no epoch step with the reinit write", tag));
  end

  // no tap event between the request and the reinit write or the reacq write
  for (longint c = request + 1; c <= write && c <= request + LOSR_WRITE; c++)
    if (losr_ep[c%LOSR_RING] != losr_ep[(c-1)%LOSR_RING])
      fail($sformatf("%s: a tap event at cycle %0d, request +%0d", tag, c, c - request));

  // the start set from the first reacq write to the last, with an epoch step each cycle
  bad   = 0;
  steps = 0;
  first = "";
  for (longint c = write + 1; c <= last_write + 1; c++) begin
    slot = int'(c % LOSR_RING);
    prev = int'((c - 1) % LOSR_RING);
    if (losr_taps[slot] != start_set) begin
      bad++;
      if (first == "") first = $sformatf(", first at request +%0d", c - request);
    end
    if (losr_ep[slot] == (losr_ep[prev] + 1) % (1 << ZR_EPOCH_W)) steps++;
  end
  $display("%s: tap register on the start set in %0d of %0d cycles of the loss, %0d epoch steps",
           tag, last_write - write + 1 - bad, last_write - write + 1, steps);
  if (bad != 0)
    fail($sformatf("%s: the tap register left the start set in %0d cycles of the loss%s", tag, bad,
                   first));
  if (steps != last_write - write + 1)
    fail($sformatf("%s: %0d epoch steps in %0d cycles with a reacq write", tag, steps,
                   last_write - write + 1));

  // the taps adapt again once the loss has ended
  moved = -1;
  for (longint c = last_write + 2; c <= last_write + LOSR_MOVE && moved < 0; c++)
    if (losr_taps[c%LOSR_RING] != start_set) moved = c;
  if (moved < 0)
    fail($sformatf("%s: the taps did not move within %0d cycles of the last reacq write", tag,
                   LOSR_MOVE));
  else $display("%s: taps adapt again %0d cycles after the last reacq write", tag, moved - last_write);

  // counts and status after the release
  host.read(12'(ZR_STATUS), status);
  if ((status & ZR_STATUS_LOS) != 0) fail($sformatf("%s: STATUS.LOS set after the release", tag));
  mon_read_cnt64(12'(ZR_CNT_SING_LO), value);
  if (value != losr_sing_before + 1)
    fail($sformatf("%s: CNT_SING went up by %0d with one request", tag, value - losr_sing_before));
  mon_read_cnt64(12'(ZR_CNT_LOS_LO), value);
  if (value != losr_los_before + 1)
    fail($sformatf("%s: CNT_LOS went up by %0d", tag, value - losr_los_before));
  mon_read_cnt64(12'(ZR_CNT_REACQ_LO), value);
  if (value != losr_reacq_before + 1)
    fail($sformatf("%s: CNT_REACQ went up by %0d", tag, value - losr_reacq_before));
  if (losr_requests.size() != 0 && losr_requests[$] > request)
    fail($sformatf("%s: a singularity request at cycle %0d during the loss", tag, losr_requests[$]));
endtask

// The centre-spike start of sing drives both outputs onto one polarization,
// and the taps of that state are kept at the first request and preloaded as
// the start set, so that every restart leaves both outputs on one
// polarization and a request follows the hold-off. A set built by hand
// cannot do it, because the cross filters of the product table hold no more
// than 0.25 at the centre tap. Each
// pass lands the first reacq write of a loss of signal at a cycle of the
// reinit: inside its run, on its write, one cycle after it and at the end of
// the loop latency after it. A last request then completes a reinit
// without a loss, and the output is scored after it.
task automatic test_lock_los_reinit();
  int lags[4] = '{40, LOSR_WRITE, LOSR_WRITE + 1, LOSR_WRITE + LOSR_LOOP};
  int reacq_lat = LOSR_REACQ_LAT;
  longint request;
  longint rise;
  longint marker;
  longint beat;
  longint count;
  longint reinit;
  bit [ZR_TAPBUS_W-1:0] start_set;

  lock_start();
  host.write(12'(ZR_MON_CTRL), (ZR_MON_CTRL_RESET & ~ZR_MON_CTRL_BLK_MASK) | LOSR_BLK);
  host.write(12'(ZR_MON_SING), (ZR_MON_SING_RESET & ~ZR_MON_SING_HOLD_MASK) |
             (32'(LOSR_HOLD) << ZR_MON_SING_HOLD_SHIFT));
  host.write(12'(ZR_MON_LOS_BEATS), (32'(LOSR_OFF) << ZR_MON_LOS_BEATS_OFF_SHIFT) | 32'(LOSR_ON));
  arm_next_and_wait("monitor settings");

  // keep the taps of the first request, before its reinit is written
  mon_wait_irq(ZR_INT_SING, LOSR_FIRST_WAIT, "lock-los-reinit first request", rise);
  if (rise < 0) return;
  start_set = dut.upd_taps;
  $display("lock-los-reinit: first request at cycle %0d, its taps kept as the singular set",
           rise - 2);
  run(LOSR_WRITE + 8);
  review_sing_enter(start_set, marker, beat);
  $display("lock-los-reinit: singular start set preloaded at symbol %0d (cycle %0d)", beat * L,
           marker);
  losr_wait_request("lock-los-reinit request after the preload", request);
  if (request < 0) return;

  foreach (lags[i]) begin
    losr_pass($sformatf("lock-los-reinit pass %0d", i + 1), request, lags[i], start_set, reacq_lat);
    losr_wait_request($sformatf("lock-los-reinit request after pass %0d", i + 1), request);
    if (request < 0) return;
  end

  // a reinit that completes, and the output after it
  reinit = request + LOSR_WRITE + 1;
  run_until(reinit + 1);
  if (!losr_done[reinit%LOSR_RING])
    fail($sformatf("lock-los-reinit: no reinit write at cycle %0d after the last request", reinit));
  mon_read_cnt64(12'(ZR_CNT_SING_LO), count);
  $display("lock-los-reinit: reinit written at cycle %0d, CNT_SING %0d", reinit, count);
  if (count != $size(lags) + 2)
    fail($sformatf("lock-los-reinit: CNT_SING %0d after %0d requests", count, $size(lags) + 2));
  check_outcome("lock-los-reinit", reinit);
  if (losr_requests[$] != request)
    fail($sformatf("lock-los-reinit: a request at cycle %0d after the last reinit", losr_requests[$]));
endtask
