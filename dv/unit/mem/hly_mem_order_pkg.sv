// ============================================================================
// hly_mem_order_pkg.sv : memory port service order reference
// ============================================================================

package hly_mem_order_pkg;
  import hly_pkg::*;

  // ==========================================================================
  // Groups of the arbitration rule
  // ==========================================================================

  typedef enum int {
    GROUP_LOWEST = 0,
    GROUP_LOWER  = 1,
    GROUP_UPPER  = 2
  } group_e;

  // Age lifts any request, and an ISO bit never lifts an over-budget one
  function automatic group_e group_of(bit iso, bit low, bit aged);
    if (aged) return GROUP_UPPER;
    if (low) return GROUP_LOWEST;
    if (iso) return GROUP_UPPER;
    return GROUP_LOWER;
  endfunction

  function automatic string group_name(group_e group);
    case (group)
      GROUP_LOWEST: return "lowest";
      GROUP_LOWER:  return "lower";
      default:      return "upper";
    endcase
  endfunction

  // ==========================================================================
  // Items and requests
  // ==========================================================================

  // An item is one line or one uncached piece. A request is what the arbiter
  // chooses among: a slot of write-back lines of one block, a piece or a line
  // read. Items of one request share its key.
  typedef struct {
    int     key;
    string  kind;
    string  name;
    bit     iso;
    part_t  part;
    longint arrive;
    bit     issued;
  } item_t;

  // ==========================================================================
  // Reference of one arbiter, seen from its AXI address channel
  // ==========================================================================

  class order_ref;
    localparam int HIST = 1 << 16;
    localparam int AGE_SLACK = 2;

    string name;
    int unsigned depth;
    int unsigned lag;
    int unsigned age_limit = 255;
    bit trace = 1'b0;

    item_t items[int];
    int pending[int][$];
    bit whole[int];
    int alive[int];
    longint since[int];
    longint ready[int];

    logic [PARTS-1:0] low_hist[HIST];
    longint first_sample = -1;
    longint now = 0;
    longint issued_at[$];

    int unsigned covers[string];
    int unsigned issues = 0;
    int unsigned judged = 0;
    int unsigned long_windows = 0;
    int unsigned violations = 0;

    // Depth counts the choices that can wait between the arbiter and the
    // channel, and lag the cycles from a request's certain presence to the
    // arbiter's view of it
    function new(string name, int unsigned depth, int unsigned lag);
      this.name  = name;
      this.depth = depth;
      this.lag   = lag;
    endfunction

    // ------------------------------------------------------------------------
    // Bookkeeping
    // ------------------------------------------------------------------------

    // Once a cycle, before any issue of that cycle
    function void sample (longint cycle, logic [PARTS-1:0] low, int unsigned limit);
      if (first_sample < 0) first_sample = cycle;
      now = cycle;
      low_hist[cycle%HIST] = low;
      age_limit = limit;
    endfunction

    function void add(int handle, int key, string kind, string name, bit iso, part_t part,
                      longint arrive);
      item_t item;
      item.key = key;
      item.kind = kind;
      item.name = name;
      item.iso = iso;
      item.part = part;
      item.arrive = arrive;
      item.issued = 1'b0;
      items[handle] = item;
      if (!alive.exists(key) || alive[key] == 0) begin
        alive[key] = 0;
        since[key] = arrive;
        ready[key] = -1;
        whole[key] = 1'b0;
      end
      alive[key]++;
      pending[key].push_back(handle);
    endfunction

    // An issued item leaves its request when it is answered
    function void retire(int handle);
      int key;
      if (!items.exists(handle)) return;
      key = items[handle].key;
      items.delete(handle);
      alive[key]--;
      if (alive[key] == 0) begin
        alive.delete(key);
        whole.delete(key);
        since.delete(key);
        ready.delete(key);
        pending.delete(key);
      end
    endfunction

    function bit waiting(int key);
      return pending.exists(key) && pending[key].size() != 0;
    endfunction

    function bit busy(int key);
      return alive.exists(key) && alive[key] > pending[key].size();
    endfunction

    // Once a cycle for every waiting request: certain means that the request
    // is known to be at the arbiter in this cycle
    function void set_certain(int key, bit certain);
      if (!alive.exists(key)) return;
      if (!certain) ready[key] = -1;
      else if (ready[key] < 0) ready[key] = now;
    endfunction

    // Whole means that every waiting item of the request is known to share one slot
    function void set_whole(int key, bit is_whole);
      if (alive.exists(key)) whole[key] = is_whole;
    endfunction

    // ------------------------------------------------------------------------
    // Bounds on a request's group in cycle d
    // ------------------------------------------------------------------------

    // The low bit as the arbiter may have seen it in cycle d, one cycle either side
    function bit low_seen(part_t part, longint d, bit every);
      longint last;
      bit any;
      bit all;
      any  = 1'b0;
      all  = 1'b1;
      last = (d + 1 > now) ? now : d + 1;
      for (longint c = d - 1; c <= last; c++) begin
        if (c < first_sample || now - c >= HIST) begin
          any = 1'b1;
          all = 1'b0;
        end else begin
          any |= low_hist[c%HIST][part];
          all &= low_hist[c%HIST][part];
        end
      end
      return every ? all : any;
    endfunction

    function bit aged_surely(int key, longint d);
      return ready[key] >= 0 && d - ready[key] >= longint'(age_limit + lag + AGE_SLACK);
    endfunction

    function bit aged_maybe(int key, longint d);
      return d - since[key] + AGE_SLACK >= longint'(age_limit);
    endfunction

    // Least group of a waiting request: unless it is whole, its slot may hold
    // any one of its items alone
    function group_e least(int key, longint d);
      group_e group;
      group_e one;
      bit aged;
      if (whole[key]) return least_holding(pending[key], d);
      group = GROUP_UPPER;
      aged  = aged_surely(key, d);
      for (int i = 0; i < pending[key].size(); i++) begin
        one = group_of(items[pending[key][i]].iso, low_seen(items[pending[key][i]].part, d, 1'b0),
                       aged);
        if (one < group) group = one;
      end
      return group;
    endfunction

    // Least group of the request that holds every item of a set
    function group_e least_holding(int handles[$], longint d);
      bit iso;
      bit low;
      iso = 1'b0;
      low = 1'b1;
      foreach (handles[i]) begin
        iso |= items[handles[i]].iso;
        low &= low_seen(items[handles[i]].part, d, 1'b0);
      end
      return group_of(iso, low, aged_surely(items[handles[0]].key, d));
    endfunction

    // Greatest group of a request: its slot may hold every waiting item of its key
    function group_e most(int key, longint d);
      bit iso;
      bit low;
      iso = 1'b0;
      low = 1'b1;
      for (int i = 0; i < pending[key].size(); i++) begin
        iso |= items[pending[key][i]].iso;
        low &= low_seen(items[pending[key][i]].part, d, 1'b1);
      end
      return group_of(iso, low, aged_maybe(key, d));
    endfunction

    // ------------------------------------------------------------------------
    // Cover bins
    // ------------------------------------------------------------------------

    function void hit(string bin);
      if (covers.exists(bin)) covers[bin]++;
      else covers[bin] = 1;
    endfunction

    function int unsigned count(string bin);
      return covers.exists(bin) ? covers[bin] : 0;
    endfunction

    // Why a chosen request ranked above one that waited
    function void cover_pair(int handles[$], int other, longint d);
      int key;
      bit x_iso;
      bit x_plain;
      bit x_low;
      bit x_high;
      bit y_iso;
      bit y_low;
      string x_kind;
      string y_kind;
      key = items[handles[0]].key;
      x_kind = items[handles[0]].kind;
      y_kind = items[pending[other][0]].kind;
      x_iso = 1'b0;
      x_plain = 1'b0;
      x_low = 1'b0;
      x_high = 1'b0;
      foreach (handles[i]) begin
        if (items[handles[i]].iso) x_iso = 1'b1;
        else x_plain = 1'b1;
        if (low_seen(items[handles[i]].part, d, 1'b1)) x_low = 1'b1;
        else if (!low_seen(items[handles[i]].part, d, 1'b0)) x_high = 1'b1;
      end
      y_iso = 1'b0;
      for (int i = 0; i < pending[other].size(); i++) y_iso |= items[pending[other][i]].iso;
      y_low = (most(other, d) == GROUP_LOWEST);

      hit($sformatf("%s over %s", x_kind, y_kind));
      if (aged_surely(key, d) && x_low && !x_high) begin
        hit(y_low ? "aged low over low" : "aged low over normal");
      end else if (x_iso && !x_low) begin
        hit(y_low ? (y_iso ? "iso over iso low" : "iso over low") : "iso over normal");
        if (x_plain) hit("slot with iso and normal lines over a lower request");
      end else if (!x_iso && !x_low) begin
        if (y_low) hit(y_iso ? "normal over iso low" : "normal over low");
      end
      if (x_low && x_high && !x_iso && y_low) begin
        hit("slot with low and normal lines over a low request");
      end
    endfunction

    // ------------------------------------------------------------------------
    // Issue check
    // ------------------------------------------------------------------------

    function string describe(int key);
      string text;
      text = "";
      for (int i = 0; i < pending[key].size(); i++) begin
        text = {
          text,
          (i == 0) ? "" : " + ",
          items[pending[key][i]].name,
          $sformatf(
              " (part %0d%s)", items[pending[key][i]].part, items[pending[key][i]].iso ? " iso" : ""
          )
        };
      end
      return text;
    endfunction

    // The items carried by one address handshake in cycle t. A request that
    // was certainly at the arbiter through every cycle in which this choice
    // could have been made, and certainly ranked above it, is a violation.
    function int issue(longint t, int handles[$], string label);
      int key;
      longint start;
      longint arrive;
      bit above;
      bit below;
      bit changed;
      int found;
      issues++;
      found = 0;
      if (handles.size() == 0) return 0;
      foreach (handles[i]) begin
        if (!items.exists(handles[i]) || items[handles[i]].issued) begin
          $error("%s order: %s issued in cycle %0d is no waiting item", name, label, t);
          violations++;
          return 1;
        end
      end
      key   = items[handles[0]].key;

      // Earliest cycle of the choice
      start = (issued_at.size() >= depth) ? issued_at[issued_at.size()-depth] : 0;
      foreach (handles[i]) begin
        arrive = items[handles[i]].arrive;
        if (arrive > start) start = arrive;
      end
      if (t - start + 2 >= HIST) begin
        long_windows++;
        start = -1;
      end

      changed = 1'b0;
      foreach (pending[other]) begin
        if (start < 0) break;
        if (other == key || pending[other].size() == 0) continue;
        if (ready[other] < 0 || ready[other] + longint'(lag) > start) continue;
        judged++;
        above = 1'b1;
        below = 1'b1;
        for (longint d = start; d <= t && (above || below); d++) begin
          if (least(other, d) <= most(key, d)) above = 1'b0;
          if (least_holding(handles, d) <= most(other, d)) below = 1'b0;
        end
        for (int i = 0; i < pending[other].size(); i++) begin
          if (low_seen(
                  items[pending[other][i]].part, ready[other], 1'b1
              ) != low_seen(
                  items[pending[other][i]].part, t, 1'b1
              ))
            changed = 1'b1;
        end
        if (above) begin
          violations++;
          found++;
          $error(
              "%s order: cycle %0d: %s issued %s, in the %s group at most, while %s waited from cycle %0d in the %s group at least",
              name, t, label, describe(key), group_name(most(key, t)), describe(other),
              ready[other], group_name(least(other, t)));
        end else if (below) begin
          cover_pair(handles, other, t);
        end
      end
      if (changed) hit("low bit changed while waiting");
      if (trace)
        $display(
            "%s order: cycle %0d: %s issued %s, window from cycle %0d",
            name,
            t,
            label,
            describe(
                key
            ),
            start
        );
      if (found != 0 || trace) print_waiting(t);

      foreach (handles[i]) begin
        items[handles[i]].issued = 1'b1;
        for (int j = 0; j < pending[key].size(); j++) begin
          if (pending[key][j] == handles[i]) begin
            pending[key].delete(j);
            break;
          end
        end
      end
      issued_at.push_back(t);
      if (issued_at.size() > depth) void'(issued_at.pop_front());
      return found;
    endfunction

    function void print_waiting(longint t);
      foreach (pending[key]) begin
        if (pending[key].size() == 0) continue;
        $display("  waiting: %s, certain from cycle %0d, group %s to %s", describe(key),
                 ready[key], group_name(least(key, t)), group_name(most(key, t)));
      end
    endfunction

    // ------------------------------------------------------------------------
    // Report
    // ------------------------------------------------------------------------

    function void report();
      $display(
          "%s order: %0d issues, %0d waiting requests judged, %0d long windows, %0d violations",
          name, issues, judged, long_windows, violations);
      foreach (covers[bin]) $display("%s order: cover \"%s\" %0d", name, bin, covers[bin]);
    endfunction

    // A rule never exercised is a failure
    function int require(string names[$]);
      int missing;
      missing = 0;
      foreach (names[i]) begin
        if (count(names[i]) == 0) begin
          $error("%s order: cover \"%s\" never hit", name, names[i]);
          missing++;
        end
      end
      return missing;
    endfunction

  endclass

endpackage
