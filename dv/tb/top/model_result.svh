// Read chain model results

// One gate line of the read chain model
typedef struct {
  int gate;
  logic [15:0] tag;
  int status;
  int iterations;
  int globals;
  int corrected;
  int energy;
  int energy_known;
} model_gate_t;

// Take every gate line of a model result file, which must come in gate order
function automatic void read_model_gates(input string path, output model_gate_t gates[$]);
  int fd;
  string line;
  model_gate_t entry;
  gates = {};
  fd = $fopen(path, "r");
  if (fd == 0) h.fail($sformatf("cannot open %s", path));
  while ($fgets(
      line, fd
  ) != 0) begin
    if (line.len() < 5 || line.substr(0, 4) != "gate ") continue;
    if ($sscanf(
            line,
            "gate %d tag 0x%h status %d iterations %d globals %d corrected %d energy %d energy_known %d",
            entry.gate,
            entry.tag,
            entry.status,
            entry.iterations,
            entry.globals,
            entry.corrected,
            entry.energy,
            entry.energy_known
        ) != 8 || entry.gate != gates.size())
      h.fail($sformatf("unparsed model line in %s: %s", path, line));
    gates.push_back(entry);
  end
  $fclose(fd);
endfunction

// Take the hex words of a file, one a line, passing over comments
function automatic void read_hex_words(input string path, output logic [63:0] words[$]);
  int fd;
  string line;
  logic [63:0] word;
  words = {};
  fd = $fopen(path, "r");
  if (fd == 0) h.fail($sformatf("cannot open %s", path));
  while ($fgets(
      line, fd
  ) != 0) begin
    if (line.len() < 2 || line[0] == "#") continue;
    if ($sscanf(line, "%h", word) != 1) h.fail($sformatf("unparsed line in %s: %s", path, line));
    words.push_back(word);
  end
  $fclose(fd);
endfunction
