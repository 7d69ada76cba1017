// ============================================================================
// unc_wrap_wlast.svh : uncached WRAP writes ended by an early WLAST
// ============================================================================

// Non-cacheable window 0, host MiB 0x060 translated to itself
localparam addr_t UNC_WRAP_BASE = 40'h00_0600_0000;

// ERR_WLAST in the cause table
localparam int UNC_WRAP_CAUSE = 2;

// Expected memory bytes. A byte never written holds its fill value.
logic [7:0] unc_wrap_image[addr_t];

// Allocation and totals
addr_t unc_wrap_next = UNC_WRAP_BASE + 'h40;
int unc_wrap_writes = 0;
longint unc_wrap_bytes = 0;
int unc_wrap_lines = 0;

// First address of each host in the parallel phase
addr_t unc_wrap_first[HOSTS];

function automatic logic [7:0] unc_wrap_old(addr_t addr);
  if (unc_wrap_image.exists(addr)) return unc_wrap_image[addr];
  return hly_mem_img_pkg::mem_fill_byte(addr);
endfunction

// ----------------------------------------------------------------------------
// Expected effect of a write
// ----------------------------------------------------------------------------

// First byte of a beat
function automatic addr_t unc_wrap_beat(addr_t addr, int len, int size, logic [1:0] burst,
                                        int beat);
  addr_t bytes;
  addr_t span;
  addr_t low;
  bytes = addr_t'(1) << size;
  span  = bytes * addr_t'(len + 1);
  if (burst == BURST_WRAP) begin
    low = addr - addr % span;
    return low + (addr - low + bytes * addr_t'(beat)) % span;
  end
  if (beat == 0) return addr;
  return addr - addr % bytes + bytes * addr_t'(beat);
endfunction

// Last byte of a beat
function automatic addr_t unc_wrap_beat_end(addr_t first, int size);
  addr_t bytes;
  bytes = addr_t'(1) << size;
  return first - first % bytes + bytes - 1;
endfunction

// Flip every data byte that equals the byte it lands on, so that a beat
// written or dropped in error always shows in memory
function automatic void unc_wrap_distinct(hly_axi_txn txn);
  addr_t first;
  int lane;
  for (int beat = 0; beat < txn.wdata.size(); beat++) begin
    first = unc_wrap_beat(txn.addr, txn.len, txn.size, txn.burst, beat);
    for (addr_t a = first; a <= unc_wrap_beat_end(first, txn.size); a++) begin
      lane = int'(a % STRB_W);
      if (txn.wdata[beat][8*lane+:8] == unc_wrap_old(a)) txn.wdata[beat][8*lane+:8] ^= 8'hFF;
    end
  end
endfunction

function automatic bit unc_wrap_listed(addr_t lines[$], addr_t line);
  foreach (lines[i]) if (lines[i] == line) return 1'b1;
  return 1'b0;
endfunction

// Strobed bytes of the beats up to WLAST
function automatic void unc_wrap_apply(hly_axi_txn txn, ref addr_t lines[$]);
  addr_t first;
  addr_t line;
  int lane;
  int taken;
  taken = txn.wlast_beat + 1;
  if (taken > int'(txn.len) + 1) taken = int'(txn.len) + 1;
  for (int beat = 0; beat < taken; beat++) begin
    first = unc_wrap_beat(txn.addr, txn.len, txn.size, txn.burst, beat);
    for (addr_t a = first; a <= unc_wrap_beat_end(first, txn.size); a++) begin
      lane = int'(a % STRB_W);
      if (!txn.wstrb[beat][lane]) continue;
      unc_wrap_image[a] = txn.wdata[beat][8*lane+:8];
      line = a - a % 64;
      if (!unc_wrap_listed(lines, line)) lines.push_back(line);
    end
  end
endfunction

// ----------------------------------------------------------------------------
// Checks
// ----------------------------------------------------------------------------

// Memory against the image, wrong bytes as ranges
function automatic int unc_wrap_mem_check(addr_t first, addr_t last, string what);
  string ranges;
  int wrong;
  bit bad;
  bit open;
  addr_t start;
  ranges = "";
  wrong  = 0;
  open   = 1'b0;
  for (addr_t a = first; a <= last; a++) begin
    bad = hly_mem_img_pkg::mem_read_byte(a) !== unc_wrap_old(a);
    unc_wrap_bytes++;
    if (bad) wrong++;
    if (bad && !open) begin
      start = a;
      open  = 1'b1;
    end
    if (open && (!bad || a == last)) begin
      ranges = {ranges, $sformatf(" 0x%010h..0x%010h", start, bad ? a : a - 1)};
      open   = 1'b0;
    end
  end
  if (wrong != 0) begin
    tb_fail($sformatf(
            "%s: %0d bytes of memory differ from the expected image:%s", what, wrong, ranges));
  end
  return wrong;
endfunction

// Written lines against the model
function automatic void unc_wrap_model_check(addr_t lines[$], string what);
  int result;
  mem_writes_drain();
  foreach (lines[i]) begin
    result = hly_model_line_check(longint'(lines[i] >> 6), hly_mem_img_pkg::mem_read_line(lines[i]),
                                  0, cycle);
    unc_wrap_lines++;
    if (result < 0) tb_fail($sformatf("%s: the model holds no line 0x%010h", what, lines[i]));
    else if (result != 0) tb_fail({what, ": ", hly_model_msg()});
  end
endfunction

// Exactly one ERR_WLAST entry, for this write
task automatic unc_wrap_log_check(int h, addr_t addr, string what);
  logic [31:0] info;
  logic [31:0] low;
  logic [31:0] high;
  logic [31:0] count;
  logic [31:0] causes;
  logic [31:0] expected;
  expected = 32'h8000_0000 | (32'(h) << 8) | 32'(UNC_WRAP_CAUSE);
  reg_read(16'h030, info);
  reg_read(16'h034, low);
  reg_read(16'h038, high);
  reg_read(16'h03C, count);
  reg_read(16'h020, causes);
  if (info !== expected) begin
    tb_fail($sformatf("%s: ERRLOG_INFO 0x%08h, expected 0x%08h", what, info, expected));
  end
  if ({high[7:0], low} !== addr) begin
    tb_fail($sformatf("%s: ERRLOG_ADDR 0x%02h_%08h, expected 0x%010h", what, high[7:0], low, addr));
  end
  if (count !== 32'd1) tb_fail($sformatf("%s: ERRLOG_COUNT 0x%08h, expected 1", what, count));
  if (!causes[UNC_WRAP_CAUSE]) begin
    tb_fail($sformatf("%s: INT_CAUSE 0x%08h lacks ERR_WLAST", what, causes));
  end
endtask

// ----------------------------------------------------------------------------
// One faulty write
// ----------------------------------------------------------------------------

// Write of `sent` beats ending in WLAST
function automatic hly_axi_txn unc_wrap_txn(addr_t addr, int len, int size, logic [1:0] burst,
                                            int sent, int strobe_pct);
  hly_axi_txn txn;
  txn = dt_write_txn(addr, len, size, burst, pick(0, 15), strobe_pct);
  dt_set_wlast(txn, sent);
  unc_wrap_distinct(txn);
  return txn;
endfunction

// One faulty write and its checks, with memory compared from the line below
// the burst to the line above it
task automatic unc_wrap_run(int h, hly_axi_txn txn, bit log, string what);
  addr_t lines [$];
  addr_t low;
  addr_t high;
  addr_t first;

  // Bytes the whole burst covers
  low  = '1;
  high = '0;
  for (int beat = 0; beat <= int'(txn.len); beat++) begin
    first = unc_wrap_beat(txn.addr, txn.len, txn.size, txn.burst, beat);
    if (first < low) low = first;
    if (unc_wrap_beat_end(first, txn.size) > high) high = unc_wrap_beat_end(first, txn.size);
  end
  what = $sformatf("%s (host %0d, %s, WLAST on beat %0d)", what, h, txn.describe(), txn.wlast_beat);

  if (log) dt_errlog_clear();
  host_push(h, txn);
  dt_wait_done(txn, 20_000, what);
  dt_check_bresp(txn, 2'b10, what);
  unc_wrap_apply(txn, lines);
  unc_wrap_writes++;
  if (log) unc_wrap_log_check(h, txn.addr, what);
  else wait_cycles(2);
  void'(unc_wrap_mem_check(low - low % 64 - 64, high - high % 64 + 127, what));
  unc_wrap_model_check(lines, what);
endtask

// Fresh area inside one page, with an unwritten line on either side
function automatic addr_t unc_wrap_area(int span, int align);
  addr_t area;
  area = unc_wrap_next;
  if (area % align != 0) area += align - area % align;
  if (area / PAGE != (area + span - 1) / PAGE) area = area - area % PAGE + PAGE + align;
  unc_wrap_next = area + span;
  if (unc_wrap_next % 64 != 0) unc_wrap_next += 64 - unc_wrap_next % 64;
  unc_wrap_next += 64;
  return area;
endfunction

// ----------------------------------------------------------------------------
// Phases
// ----------------------------------------------------------------------------

// Read data against the image
function automatic void unc_wrap_read_check(hly_axi_txn reader, string what);
  addr_t first;
  int lane;
  if (!reader.done || reader.rdata.size() != int'(reader.len) + 1) begin
    tb_fail($sformatf("%s: %0d of %0d beats returned", what, reader.rdata.size(), reader.len + 1));
    return;
  end
  for (int beat = 0; beat <= int'(reader.len); beat++) begin
    if (reader.resp[beat] !== 2'b00) begin
      tb_fail($sformatf("%s: beat %0d RRESP %0d", what, beat, reader.resp[beat]));
      return;
    end
    first = unc_wrap_beat(reader.addr, reader.len, reader.size, reader.burst, beat);
    for (addr_t a = first; a <= unc_wrap_beat_end(first, reader.size); a++) begin
      lane = int'(a % STRB_W);
      if (reader.rdata[beat][8*lane+:8] !== unc_wrap_old(a)) begin
        tb_fail($sformatf(
                "%s: byte 0x%010h reads 0x%02h, expected 0x%02h",
                what,
                a,
                reader.rdata[beat][8*lane+:8],
                unc_wrap_old(
                    a
                )
                ));
        return;
      end
    end
  end
endfunction

// A line filled with known bytes, then a WRAP with WLAST on beat `sent` - 1.
// Exactly the bytes in [keep_low, keep_high] of the line keep the fill.
task automatic unc_wrap_directed(int h, int size, int len, int offset, int sent, int keep_low,
                                 int keep_high);
  hly_axi_txn fill;
  hly_axi_txn txn;
  hly_axi_txn reader;
  addr_t line;
  addr_t lines[$];
  string what;
  int wrong;
  logic [7:0] value;

  line = unc_wrap_area(64, 64);
  what = $sformatf("directed WRAP at line 0x%010h + 0x%02h", line, offset);

  // Known bytes 0xC0 to 0xFF
  fill = make_burst(1'b1, line, 8'd1, 3'd5, BURST_INCR, 6'd9);
  for (int k = 0; k < 64; k++) fill.wdata[k/32][8*(k%32)+:8] = 8'hC0 | 8'(k);
  host_push(h, fill);
  dt_wait_done(fill, 20_000, {what, ", fill"});
  dt_check_bresp(fill, 2'b00, {what, ", fill"});
  unc_wrap_apply(fill, lines);
  void'(unc_wrap_mem_check(line, line + 63, {what, ", fill"}));

  txn = unc_wrap_txn(line + addr_t'(offset), len, size, BURST_WRAP, sent, 0);
  unc_wrap_run(h, txn, 1'b1, what);

  // The fill stays in exactly the missing beats' bytes
  wrong = 0;
  for (int k = 0; k < 64; k++) begin
    value = hly_mem_img_pkg::mem_read_byte(line + addr_t'(k));
    if ((k >= keep_low && k <= keep_high) != (value == (8'hC0 | 8'(k)))) wrong++;
  end
  if (wrong != 0) begin
    tb_fail($sformatf(
            "%s: %0d bytes break the rule that only 0x%02h..0x%02h keep the fill",
            what,
            wrong,
            keep_low,
            keep_high
            ));
  end

  // Uncached read of the line against the image and the model
  reader = make_burst(1'b0, line, 8'd1, 3'd5, BURST_INCR, 6'd9);
  host_push(h, reader);
  dt_wait_done(reader, 20_000, {what, ", read back"});
  unc_wrap_read_check(reader, {what, ", read back"});
endtask

// Every WRAP that fits in a line: each size, length, start beat and early
// WLAST, with the container moving through the line and partial strobes on
// every third write. The writes take the host ports in turn.
task automatic unc_wrap_sweep();
  addr_t area;
  addr_t container;
  int span;
  int index;
  hly_axi_txn txn;
  index = 0;
  for (int size = 0; size <= 5; size++) begin
    for (int len = 1; len <= 15; len = 2 * len + 1) begin
      span = (len + 1) << size;
      if (span > 64) continue;
      for (int start = 0; start <= len; start++) begin
        for (int sent = 1; sent <= len; sent++) begin
          area = unc_wrap_area(64, 64);
          container = area + addr_t'((index % (64 / span)) * span);
          txn = unc_wrap_txn(
              container + addr_t'(start << size),
              len,
              size,
              BURST_WRAP,
              sent,
              (index % 3 == 2) ? 50 : 0
          );
          unc_wrap_run(index % HOSTS, txn, 1'b1, $sformatf("sweep write %0d", index));
          index++;
        end
      end
    end
  end
  $display("unc_wrap_wlast: %0d WRAP writes inside one line swept", index);
endtask

// WRAP bursts longer than a line and INCR bursts across lines
task automatic unc_wrap_cross();
  int shapes[6][2] = '{'{5, 3}, '{5, 7}, '{5, 15}, '{4, 7}, '{4, 15}, '{3, 15}};
  hly_axi_txn txn;
  addr_t area;
  int size;
  int len;
  int span;
  int index;
  index = 0;
  foreach (shapes[i]) begin
    size = shapes[i][0];
    len  = shapes[i][1];
    span = (len + 1) << size;
    for (int k = 0; k < 4; k++) begin
      area = unc_wrap_area(span, span);
      txn = unc_wrap_txn(
          area + addr_t'(pick(
              0, len
          ) << size),
          len,
          size,
          BURST_WRAP,
          pick(
              1, len
          ),
          (k == 3) ? 50 : 0
      );
      unc_wrap_run(index % HOSTS, txn, 1'b1, $sformatf("long WRAP %0d", index));
      index++;
    end
  end
  for (int k = 0; k < 24; k++) begin
    addr_t offset;
    size   = k % 6;
    len    = (k < 18) ? pick(1, 15) : pick(16, 40);
    span   = (len + 1) << size;
    offset = addr_t'(pick(0, 63));
    if (k % 4 != 3) offset -= offset % (addr_t'(1) << size);
    area = unc_wrap_area(span + 64, 64);
    txn  = unc_wrap_txn(area + offset, len, size, BURST_INCR, pick(1, len), (k % 3 == 1) ? 50 : 0);
    unc_wrap_run(index % HOSTS, txn, 1'b1, $sformatf("INCR %0d", index));
    index++;
  end
  $display("unc_wrap_wlast: %0d longer WRAP and INCR writes", index);
endtask

// Random in-line WRAP writes on all host ports at once. Each port keeps to
// its own pages, and the shared log is checked for the count at the end.
task automatic unc_wrap_host_stream(int h, int count);
  hly_axi_txn txn;
  addr_t line;
  int size;
  int len;
  for (int i = 0; i < count; i++) begin
    size = pick(0, 5);
    len  = (2 << pick(0, 3)) - 1;
    while (((len + 1) << size) > 64) len = (len + 1) / 2 - 1;
    line = UNC_WRAP_BASE + 'h8_0000 + addr_t'(h) * 'h1_0000 + addr_t'(i) * 'h80 + 'h40;
    txn = unc_wrap_txn(
        line + addr_t'(pick(
            0, (64 >> size) - 1
        ) << size),
        len,
        size,
        BURST_WRAP,
        pick(
            1, len
        ),
        (i % 2) ? 50 : 0
    );
    if (i == 0) unc_wrap_first[h] = txn.addr;
    unc_wrap_run(h, txn, 1'b0, $sformatf("parallel write %0d", i));
  end
endtask

task automatic unc_wrap_parallel(int count);
  logic [31:0] info;
  logic [31:0] low;
  logic [31:0] high;
  logic [31:0] count_value;
  int source;

  dt_errlog_clear();
  hosts_backpressure(60, 60);
  dt_mem_ready(50, 20);
  fork
    unc_wrap_host_stream(0, count);
    unc_wrap_host_stream(1, count);
    unc_wrap_host_stream(2, count);
    unc_wrap_host_stream(3, count);
  join
  hosts_backpressure(100, 100);
  dt_mem_ready(100, 0);

  // One entry for every write, the first of them in full
  reg_read(16'h030, info);
  reg_read(16'h034, low);
  reg_read(16'h038, high);
  reg_read(16'h03C, count_value);
  source = int'(info[11:8]);
  if (count_value !== (32'h8000_0000 | 32'(HOSTS * count))) begin
    tb_fail($sformatf(
            "parallel writes: ERRLOG_COUNT 0x%08h, expected %0d with overflow",
            count_value,
            HOSTS * count
            ));
  end
  if (!info[31] || info[4:0] != 5'(UNC_WRAP_CAUSE) || source >= HOSTS) begin
    tb_fail($sformatf("parallel writes: ERRLOG_INFO 0x%08h", info));
  end else if ({high[7:0], low} !== unc_wrap_first[source]) begin
    tb_fail($sformatf(
            "parallel writes: ERRLOG_ADDR 0x%02h_%08h, expected host %0d's first 0x%010h",
            high[7:0],
            low,
            source,
            unc_wrap_first[source]
            ));
  end
endtask

// Page reads of the written range
task automatic unc_wrap_read_back(addr_t first, addr_t last);
  hly_axi_txn reader;
  int index;
  index = 0;
  for (addr_t page = first - first % PAGE; page <= last; page += PAGE) begin
    reader = make_burst(1'b0, page, 8'd127, 3'd5, BURST_INCR, 6'(index % 16));
    host_push(index % HOSTS, reader);
    dt_wait_done(reader, 50_000, $sformatf("read back of page 0x%010h", page));
    unc_wrap_read_check(reader, $sformatf("read back of page 0x%010h", page));
    index++;
  end
endtask

task automatic test_unc_wrap_wlast();
  int count = 16;
  void'($value$plusargs("UNC_WRAP_PARALLEL=%d", count));
  dt_set_window(0, win_ctrl(1'b0, 0, 1'b0, 0, 1'b0, 1'b0), 20'h060, 20'h060, 20'h060);
  commit_windows(10_000);
  mem_write_checks_on();

  // The two shapes of the fault, on every port
  for (int h = 0; h < HOSTS; h++) begin
    unc_wrap_directed(h, 3, 7, 'h28, 7, 'h20, 'h27);
    unc_wrap_directed(h, 2, 15, 'h24, 9, 'h08, 'h23);
  end

  unc_wrap_sweep();
  unc_wrap_cross();
  unc_wrap_parallel(count);
  unc_wrap_read_back(UNC_WRAP_BASE, unc_wrap_next);
  for (int h = 0; h < HOSTS; h++) begin
    addr_t page = UNC_WRAP_BASE + 'h8_0000 + addr_t'(h) * 'h1_0000;
    unc_wrap_read_back(page, page + addr_t'(count) * 'h80 + 'h40);
  end

  $display("unc_wrap_wlast: %0d writes with an early WLAST, %0d bytes and %0d lines compared",
           unc_wrap_writes, unc_wrap_bytes, unc_wrap_lines);
  if (unc_wrap_writes == 0 || unc_wrap_lines == 0) tb_fail("no write was checked");
endtask

initial begin
  if (test_selected("unc_wrap_wlast")) begin
    wait_ready();
    test_unc_wrap_wlast();
    finish_test();
  end
end
