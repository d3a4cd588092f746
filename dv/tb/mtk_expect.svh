// ============================================================================
// mtk_expect.svh : key and value lines of a scenario's expectations
// ============================================================================
class mtk_expect;

  string  values[string];
  string  lines[string][$];
  bit     loaded;

  // Codes rather than escapes, which not every tool reads alike
  static function bit is_space(byte c);
    return c == 8'd32 || c == 8'd9 || c == 8'd10 || c == 8'd13;
  endfunction

  static function void split(string text, ref string words[$]);
    int start;
    words.delete();
    start = -1;
    for (int k = 0; k <= text.len(); k++) begin
      if (k == text.len() || is_space(text.getc(k))) begin
        if (start >= 0) begin
          words.push_back(text.substr(start, k - 1));
        end
        start = -1;
      end else if (start < 0) begin
        start = k;
      end
    end
  endfunction

  // The first word of a line is its key. A key can repeat, every line is kept.
  function void load(string path);
    int    fd;
    string line;
    string words[$];
    string key;
    string rest;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      return;
    end
    loaded = 1'b1;
    while (!$feof(fd)) begin
      line = "";
      if ($fgets(line, fd) == 0) begin
        break;
      end
      split(line, words);
      if (words.size() == 0 || words[0].getc(0) == "#") begin
        continue;
      end
      key  = words[0];
      rest = "";
      for (int k = 1; k < words.size(); k++) begin
        rest = (k == 1) ? words[k] : {rest, " ", words[k]};
      end
      values[key] = rest;
      lines[key].push_back(rest);
    end
    $fclose(fd);
  endfunction

  function bit has(string key);
    return values.exists(key);
  endfunction

  function string get(string key, string fallback);
    return values.exists(key) ? values[key] : fallback;
  endfunction

  function longint get_int(string key, longint fallback);
    longint value;
    if (!values.exists(key)) begin
      return fallback;
    end
    if ($sscanf(values[key], "%d", value) != 1) begin
      return fallback;
    end
    return value;
  endfunction

  function real get_real(string key, real fallback);
    real value;
    if (!values.exists(key)) begin
      return fallback;
    end
    if ($sscanf(values[key], "%f", value) != 1) begin
      return fallback;
    end
    return value;
  endfunction

  function int count(string key);
    return lines.exists(key) ? lines[key].size() : 0;
  endfunction

  function string line(string key, int index);
    return lines[key][index];
  endfunction

endclass
