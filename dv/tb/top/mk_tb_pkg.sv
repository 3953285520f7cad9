// Top-level testbench types

package mk_tb_pkg;

  // Gate kinds of the harness
  typedef enum int {
    KIND_READ  = 0,
    KIND_WRITE = 1,
    KIND_SERVO = 2
  } gate_kind_e;

  // One LDPC code as the loader takes it
  class mk_tb_code;
    int mb;
    int nb;
    int k;
    int x;
    int m;
    logic [31:0] dec[$];
    logic [31:0] enc[$];

    // Read <base>.txt, <base>_dec.hex and <base>_enc.hex
    function void read(input string base);
      logic [31:0] words[768];
      int fd;
      string line;
      string key;
      int value;
      fd = $fopen({base, ".txt"}, "r");
      if (fd == 0) $fatal(1, "cannot open %s.txt", base);
      while ($fgets(
          line, fd
      ) != 0) begin
        if ($sscanf(line, "%s %d", key, value) != 2) continue;
        case (key)
          "MB": mb = value;
          "NB": nb = value;
          "K": k = value;
          "X": x = value;
          "M": m = value;
          default: ;
        endcase
      end
      $fclose(fd);
      dec   = {};
      enc   = {};
      words = '{default: '1};
      $readmemh({base, "_dec.hex"}, words);
      foreach (words[i]) if (words[i] !== '1) dec.push_back(words[i]);
      words = '{default: '1};
      $readmemh({base, "_enc.hex"}, words);
      foreach (words[i]) if (words[i] !== '1) enc.push_back(words[i]);
      $display("code %s: MB %0d NB %0d K %0d x %0d m %0d, %0d decoder and %0d encoder entries",
               base, mb, nb, k, x, m, dec.size(), enc.size());
    endfunction

    function mk_tb_code copy();
      mk_tb_code other = new();
      other.mb  = mb;
      other.nb  = nb;
      other.k   = k;
      other.x   = x;
      other.m   = m;
      other.dec = dec;
      other.enc = enc;
      return other;
    endfunction
  endclass

endpackage
