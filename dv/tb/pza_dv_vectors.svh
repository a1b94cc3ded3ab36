// Reference vectors from cocotbext-pcie

class pza_vectors;
  string directory;
  int errors;
  int checked;

  // Type 1 header reset values and write masks, [0] upstream, [1] downstream
  bit [31:0] header_reset[2][16];
  bit [31:0] header_mask[2][16];
  bit inject_fault;  // flip a bit of every vector read, to show that the comparison fails

  // TLPs by name, for the framed vectors
  dw_q_t tlp_by_name[string];

  function new(string dir);
    directory = dir;
  endfunction

  function void fail(string text);
    errors++;
    if (errors <= 10) $display("[vectors] ERROR %s", text);
    else if (errors == 11) $display("[vectors] further mismatches are counted, not printed");
  endfunction

  // Open a vector file and skip to its records
  function int open_file(string name);
    int fd = $fopen({directory, "/", name}, "r");
    if (fd == 0) fail($sformatf("cannot open %s/%s", directory, name));
    return fd;
  endfunction

  function bit next_record(int fd, output string line);
    while (!$feof(
        fd
    )) begin
      line = "";
      void'($fgets(line, fd));
      if (line.len() > 1 && line.getc(0) != "#") return 1;
    end
    return 0;
  endfunction

  function bit [31:0] read_dw(int fd);
    string line;
    bit [31:0] value;
    if (!next_record(fd, line) || $sscanf(line, "%h", value) != 1) fail("truncated vector record");
    return inject_fault ? value ^ 32'h0000_0400 : value;
  endfunction

  // Check TLP packing against every TLP vector
  function void check_tlps();
    int fd = open_file("tlp_vectors.txt");
    string line, kind, name;
    bit [63:0] field[22];
    if (fd == 0) return;
    while (next_record(
        fd, line
    )) begin
      pza_tlp tlp = new();
      pza_tlp again = new();
      dw_q_t expected, produced;
      int count;
      count = $sscanf(
          line,
          "%s %s %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
          kind,
          name,
          field[0],
          field[1],
          field[2],
          field[3],
          field[4],
          field[5],
          field[6],
          field[7],
          field[8],
          field[9],
          field[10],
          field[11],
          field[12],
          field[13],
          field[14],
          field[15],
          field[16],
          field[17],
          field[18],
          field[19],
          field[20],
          field[21]
      );
      if (count != 24 || kind != "tlp") begin
        fail($sformatf("bad TLP record: %s", line));
        break;
      end
      for (int i = 0; i < int'(field[21]); i++) expected.push_back(read_dw(fd));
      tlp.fmt = 3'(field[0]);
      tlp.kind = 5'(field[1]);
      tlp.tc = 3'(field[2]);
      tlp.attr = 3'(field[3]);
      tlp.th = 1'(field[4]);
      tlp.td = 1'(field[5]);
      tlp.ep = 1'(field[6]);
      tlp.at = 2'(field[7]);
      tlp.length = 10'(field[8]);
      tlp.requester_id = 16'(field[9]);
      tlp.tag = 10'(field[10]);
      tlp.first_be = 4'(field[11]);
      tlp.last_be = 4'(field[12]);
      tlp.address = {32'(field[13]), 32'(field[14])};
      tlp.completer_id = 16'(field[15]);
      tlp.status = 3'(field[16]);
      tlp.bcm = 1'(field[17]);
      tlp.byte_count = 12'(field[18]);
      tlp.lower_address = 7'(field[19]);
      tlp.msg_code = 8'(field[20]);
      if (tlp.has_data())
        for (int i = tlp.is_4dw() ? 4 : 3; i < expected.size(); i++)
        tlp.payload.push_back(expected[i]);
      produced = tlp.pack();
      checked++;
      if (produced != expected)
        fail($sformatf("TLP %s packs to %p, cocotbext-pcie gives %p", name, produced, expected));
      again.unpack(expected);
      if (again.pack() != expected)
        fail($sformatf("TLP %s does not survive unpack and pack", name));
      tlp_by_name[name] = expected;
    end
    $fclose(fd);
  endfunction

  // Check DLLP packing and CRC-16 against every DLLP vector
  function void check_dllps();
    int fd = open_file("dllp_vectors.txt");
    string line, kind, name;
    bit [31:0] field[10];
    if (fd == 0) return;
    while (next_record(
        fd, line
    )) begin
      bit [31:0] body;
      bit [ 7:0] dllp_type;
      if ($sscanf(
              line,
              "%s %s %h %h %h %h %h %h %h %h %h %h",
              kind,
              name,
              field[0],
              field[1],
              field[2],
              field[3],
              field[4],
              field[5],
              field[6],
              field[7],
              field[8],
              field[9]
          ) != 12) begin
        fail($sformatf("bad DLLP record: %s", line));
        break;
      end
      dllp_type = 8'(field[0]);
      case (dllp_type[7:4])
        4'h4, 4'h5, 4'h6, 4'hC, 4'hD, 4'hE, 4'h8, 4'h9, 4'hA:
        body = dllp_fc(dllp_type[7:4], 8'(field[3]), 12'(field[5]), 2'(field[2]), 2'(field[4]));
        default:
        if (dllp_type == 8'h00) body = dllp_ack(12'(field[1]));
        else if (dllp_type == 8'h10) body = dllp_nak(12'(field[1]));
        else if (dllp_type == 8'h02) body = dllp_dlf(23'(field[6]), field[7][0]);
        else body = {dllp_type, 24'd0};
      endcase
      checked++;
      if (body != field[8])
        fail($sformatf("DLLP %s packs to %08x, cocotbext-pcie gives %08x", name, body, field[8]));
      if (dllp_crc_dw(field[8]) != field[9])
        fail($sformatf(
             "DLLP %s CRC %08x, cocotbext-pcie gives %08x", name, dllp_crc_dw(field[8]), field[9]));
    end
    $fclose(fd);
  endfunction

  // Check sequence DW and LCRC of every framed TLP
  function void check_framed();
    int fd = open_file("dll_tlp_vectors.txt");
    string line, kind, name;
    bit [31:0] seq, count;
    if (fd == 0) return;
    while (next_record(
        fd, line
    )) begin
      dw_q_t frame, inner;
      if ($sscanf(line, "%s %s %h %h", kind, name, seq, count) != 4) begin
        fail($sformatf("bad framed record: %s", line));
        break;
      end
      for (int i = 0; i < int'(count); i++) frame.push_back(read_dw(fd));
      inner = frame[1:$-1];
      checked++;
      if (frame[0] != {20'd0, seq[11:0]})
        fail($sformatf("framed %s sequence DW %08x", name, frame[0]));
      if (tlp_lcrc(seq[11:0], inner) != frame[$])
        fail($sformatf(
             "framed %s LCRC %08x, vector %08x", name, tlp_lcrc(seq[11:0], inner), frame[$]));
      if (!tlp_by_name.exists(name) || tlp_by_name[name] != inner)
        fail($sformatf("framed %s body differs", name));
    end
    $fclose(fd);
  endfunction

  function void load_header();
    int fd = open_file("type1_header_vectors.txt");
    string line, kind, label;
    bit [31:0] reg_index, reset, mask;
    if (fd == 0) return;
    while (next_record(
        fd, line
    )) begin
      int side;
      if ($sscanf(
              line, "%s %s %h %h %h", kind, label, reg_index, reset, mask
          ) != 5 || reg_index > 15) begin
        fail($sformatf("bad header record: %s", line));
        break;
      end
      side = label == "upstream" ? 0 : 1;
      header_reset[side][reg_index] = reset;
      header_mask[side][reg_index] = mask;
      checked++;
    end
    $fclose(fd);
  endfunction

  // Run every vector check; the count of mismatches is returned
  function int check_all();
    check_tlps();
    check_dllps();
    check_framed();
    load_header();
    if (checked < 100) fail($sformatf("only %0d vectors found in %s", checked, directory));
    $display("[vectors] %0d vectors checked, %0d mismatches", checked, errors);
    return errors;
  endfunction
endclass
