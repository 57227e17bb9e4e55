// array reads per structure, counted at the read enables of the RAM wrappers

package hf_power_pkg;

  longint unsigned counts[$];
  string order[$];

  // Every monitor looks its key up once and then counts by index, because a lookup by a path
  // string in every read cycle cost several percent of the top-level run time.
  function automatic int slot(string key);
    foreach (order[i]) if (order[i] == key) return i;
    order.push_back(key);
    counts.push_back(0);
    return order.size() - 1;
  endfunction

  // A wrapper is named by its path below the design top without the bank, way
  // and tiling levels, and the known structures by their short names.
  function automatic string structure(string path);
    string parts[$];
    string part;
    string name;
    string last;
    string parent;
    int start;
    start = 0;
    for (int i = 0; i <= path.len(); i++) begin
      if (i == path.len() || path[i] == ".") begin
        part = path.substr(start, i - 1);
        start = i + 1;
        if (part == "u_ram" || part == "u_bank" || part == "u_tiles" || part == "g_macro" ||
            part == "g_flops" || (part.len() > 7 && part.substr(0, 6) == "g_bank[") ||
            (part.len() > 6 && part.substr(0, 5) == "g_way["))
          continue;
        if (part.len() > 2 && part.substr(0, 1) == "u_") part = part.substr(2, part.len() - 1);
        parts.push_back(part);
      end
    end
    name = "";
    foreach (parts[i]) name = (name == "") ? parts[i] : {name, ".", parts[i]};
    last = (parts.size() > 0) ? parts[parts.size()-1] : "";
    parent = (parts.size() > 1) ? parts[parts.size()-2] : "";
    if (last == "btb") return "btb";
    if (last == "bim" && parent == "tage") return "bim";
    if (parent == "icache" && last == "tag") return "ic_tag";
    if (parent == "icache" && (last == "data_lo" || last == "data_hi")) return "ic_data";

    // table i is g_table[i - 1] of the TAGE, ITTAGE or corrector unit
    if (parts.size() > 2 && last == "table" && parent.len() == 10 &&
        parent.substr(0, 7) == "g_table[") begin
      if (parts[parts.size()-3] == "tage") return $sformatf("t%0d", parent.substr(8, 8).atoi() + 1);
      if (parts[parts.size()-3] == "ittage")
        return $sformatf("it%0d", parent.substr(8, 8).atoi() + 1);
    end
    if (parent == "sc" && last.len() == 10 && last.substr(0, 7) == "g_table[")
      return $sformatf("sc%0d", last.substr(8, 8).atoi() + 1);
    return name;
  endfunction

endpackage

module hf_power_ram_mon (
    input wire clk,
    input wire read
);

  int id;
  initial id = hf_power_pkg::slot($sformatf("%m"));

  always @(posedge clk) begin
    if (read) hf_power_pkg::counts[id]++;
  end

endmodule

module hf_power_event_mon #(
    parameter string NAME = "event"
) (
    input wire clk,
    input wire fire
);

  int id;
  initial id = hf_power_pkg::slot(NAME);

  always @(posedge clk) begin
    if (fire) hf_power_pkg::counts[id]++;
  end

endmodule

module hf_power_report (
    input wire clk
);

  string report_path;
  initial report_path = $sformatf("%m");

  // wrapper paths are summed per structure below the design top
  final begin
    string run_name;
    string prefix;
    string key;
    string name;
    string line;
    string names[$];
    string report_suffix = "u_power_report";
    string monitor_suffix = ".u_power_mon";
    longint unsigned sums[string];
    prefix = report_path.substr(0, report_path.len() - report_suffix.len() - 1);
    foreach (hf_power_pkg::order[i]) begin
      key = hf_power_pkg::order[i];
      name = key;
      if (key.len() > prefix.len() && key.substr(0, prefix.len() - 1) == prefix) begin
        key = key.substr(prefix.len(), key.len() - 1);
        name = hf_power_pkg::structure(key.substr(0, key.len() - monitor_suffix.len() - 1));
      end
      if (!sums.exists(name)) begin
        sums[name] = 0;
        names.push_back(name);
      end
      sums[name] += hf_power_pkg::counts[i];
    end
    if (!$value$plusargs("name=%s", run_name) && !$value$plusargs("test=%s", run_name))
      run_name = "top";
    line = $sformatf("METRIC %s array_reads", run_name);
    foreach (names[i]) line = {line, $sformatf(" %s=%0d", names[i], sums[names[i]])};
    $display("%s", line);
  end

endmodule

bind hf_ram_sp hf_power_ram_mon u_power_mon (
    .clk (clk),
    .read(en && !we)
);
bind hf_ram_1r1w hf_power_ram_mon u_power_mon (
    .clk (clk),
    .read(re)
);
bind hf_ftq hf_power_event_mon #(
    .NAME("predicted_blocks")
) u_power_blocks (
    .clk (clk),
    .fire(alloc_fire)
);
bind hf_fetch hf_power_event_mon #(
    .NAME("fetched_blocks")
) u_power_blocks (
    .clk (clk),
    .fire(new_alloc)
);
bind hf_ubtb hf_power_event_mon #(
    .NAME("ubtb")
) u_power_lookups (
    .clk (clk),
    .fire(lk_valid)
);
bind hf_ifu hf_power_report u_power_report (.clk(clk));
