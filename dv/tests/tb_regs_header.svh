string header_path = "sw/kvr_regs.h";
logic [31:0] header[string];

function automatic bit is_decimal(input string text);
  if (text.len() == 0) return 1'b0;
  for (int i = 0; i < text.len(); i++) if (text[i] < "0" || text[i] > "9") return 1'b0;
  return 1'b1;
endfunction

task automatic read_header(output bit ok);
  int fd, unparsed;
  string line, word, name, value;
  void'($value$plusargs("regs_header=%s", header_path));
  header.delete();
  fd = $fopen(header_path, "r");
  check(fd != 0, "header_open", header_path);
  ok = 1'b0;
  if (fd == 0) return;
  unparsed = 0;
  while (!$feof(
      fd
  )) begin
    line = "";
    void'($fgets(line, fd));
    if ($sscanf(line, "%s %s %s", word, name, value) != 3 || word != "#define") continue;
    if (value.len() > 1 && (value[value.len()-1] == "u" || value[value.len()-1] == "U"))
      value = value.substr(0, value.len() - 2);
    if (value.len() > 2 && value.substr(0, 1) == "0x")
      header[name] = value.substr(2, value.len() - 1).atohex();
    else if (is_decimal(value)) header[name] = value.atoi();
    else begin
      unparsed++;
      $display("header: %s = %s not parsed", name, value);
    end
  end
  $fclose(fd);
  ok = unparsed == 0 && header.num() > 0;
  check(ok, "header_parsed", $sformatf(
        "%0d names from %s, %0d not parsed", header.num(), header_path, unparsed));
endtask

function automatic logic [31:0] header_value(input string name, input logic [31:0] default_value);
  return header.exists(name) ? header[name] : default_value;
endfunction

// Field of a register value by its mask in the header, as KVR_STATUS_STATE
function automatic logic [31:0] header_field(input string prefix, input logic [31:0] value);
  logic [31:0] mask;
  mask = header[{prefix, "_MASK"}];
  if (mask == 0) return '0;
  value = value & mask;
  while (!mask[0]) begin
    mask  = mask >> 1;
    value = value >> 1;
  end
  return value;
endfunction
