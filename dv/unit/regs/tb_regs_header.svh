// Register table printed from sw/lvt_regs.h, checked through APB. Included in tb_regs.

typedef struct {
  int        offset;
  string     access;
  bit [31:0] fields;
  bit [31:0] writable;
  bit [31:0] reset;
  string     name;
} header_reg_t;

header_reg_t header_regs[$];
int          header_index[int];
string       header_gaps[int];
bit          header_field_defined[int];
int          header_field_offset = -1;
int          header_field_shift;
bit   [31:0] header_field_mask;
int          header_ctrl_offset = -1;
bit   [31:0] header_arm_bit;
bit   [31:0] header_disarm_bit;
int          header_illegal_offset = -1;
bit   [31:0] header_illegal_value;

function automatic bit [31:0] byte_mask(bit [3:0] strb);
  bit [31:0] mask;
  for (int i = 0; i < 4; i++) mask[8*i+:8] = {8{strb[i]}};
  return mask;
endfunction

// TABLE
task automatic header_load(string path);
  int          fd;
  int          count;
  int          id;
  string       line;
  string       kind;
  string       name;
  header_reg_t entry;

  fd = $fopen(path, "r");
  check(fd != 0, {"header table opens: ", path});
  if (fd == 0) return;

  while ($fgets(line, fd) > 0) begin
    if ($sscanf(line, "%s", kind) != 1) continue;
    case (kind)
      "REG": begin
        count = $sscanf(line, "REG %h %s %h %h %h %s", entry.offset, entry.access, entry.fields,
                        entry.writable, entry.reset, entry.name);
        check(count == 6 && (entry.access == "RO" || entry.access == "RW" ||
                             entry.access == "SH" || entry.access == "W1" ||
                             entry.access == "W1C"), {"table line parses: ", line});
        check(!header_index.exists(entry.offset) && !header_gaps.exists(entry.offset),
              $sformatf("offset 0x%03h listed once", entry.offset));
        header_index[entry.offset] = header_regs.size();
        header_regs.push_back(entry);
      end
      "GAP": begin
        count = $sscanf(line, "GAP %h %s", id, name);
        check(count == 2, {"table line parses: ", line});
        header_gaps[id] = name;
      end
      "FIELD": begin
        count = $sscanf(line, "FIELD %d %s", id, name);
        check(count == 2 && id >= 0 && id < 64, {"table line parses: ", line});
        header_field_defined[id] = 1;
      end
      "FIELDREG": begin
        count = $sscanf(line, "FIELDREG %h %h %h", header_field_offset, header_field_shift,
                        header_field_mask);
        check(count == 3, {"table line parses: ", line});
      end
      "CTRL": begin
        count = $sscanf(line, "CTRL %h %h %h", header_ctrl_offset, header_arm_bit,
                        header_disarm_bit);
        check(count == 3, {"table line parses: ", line});
      end
      "ILLEGAL": begin
        count = $sscanf(line, "ILLEGAL %h %h", header_illegal_offset, header_illegal_value);
        check(count == 2, {"table line parses: ", line});
      end
      default: check(0, {"table line parses: ", line});
    endcase
  end
  $fclose(fd);

  check(header_regs.size() > 0 && header_field_offset >= 0 && header_ctrl_offset >= 0 &&
        header_illegal_offset >= 0, "table has registers, field ids, CTRL and an illegal write");
  $display("header table: %0d registers, %0d missing instances, %0d field ids",
           header_regs.size(), header_gaps.size(), header_field_defined.size());
endtask

function automatic int header_offset(string name);
  foreach (header_regs[i]) if (header_regs[i].name == name) return header_regs[i].offset;
  check(0, {"table names ", name});
  return 'hFFC;
endfunction

// RESET VALUES
task automatic header_reset_values(string when);
  bit [31:0] data;
  foreach (header_regs[i]) begin
    read(header_regs[i].offset, data);
    check(!error && data == header_regs[i].reset, $sformatf(
          "%s: %s reads 0x%08h err %0d, header reset 0x%08h", when, header_regs[i].name, data,
          error, header_regs[i].reset));
  end
endtask

// UNMAPPED ADDRESSES AND MISSING INSTANCES
task automatic header_unmapped();
  bit [31:0] data;
  int        offset;
  int        gaps_checked;
  gaps_checked = 0;
  for (int word = 0; word < 1024; word++) begin
    offset = 4 * word;
    if (header_index.exists(offset)) continue;
    master.transfer(1, offset | $urandom_range(3), 32'hFFFF_FFFF, 4'hF, data, error);
    check(error && !master.last_commit && !master.last_disarm, $sformatf(
          "write 0x%03h outside the table answers PSLVERR and acts on nothing", offset));
    read(offset | $urandom_range(3), data);
    check(error, $sformatf("read 0x%03h outside the table answers PSLVERR", offset));
    if (header_gaps.exists(offset)) gaps_checked++;
  end
  check(gaps_checked == header_gaps.size(), $sformatf(
        "%0d of %0d missing-instance registers checked", gaps_checked, header_gaps.size()));
endtask

// WRITABLE BITS, STROBES AND READ-ONLY REGISTERS
task automatic header_rw(header_reg_t entry);
  bit [31:0] lane;
  for (int b = 0; b < 4; b++) begin
    lane = byte_mask(4'(1 << b));
    master.transfer(1, entry.offset, 32'h0, 4'hF, rdata, error);
    master.transfer(1, entry.offset, 32'hFFFF_FFFF, 4'(1 << b), rdata, error);
    expect_read(entry.offset, entry.writable & lane, $sformatf("%s ones through strobe %0d",
                                                                 entry.name, b));
    master.transfer(1, entry.offset, 32'hFFFF_FFFF, 4'hF, rdata, error);
    expect_read(entry.offset, entry.writable, {entry.name, " all ones"});
    master.transfer(1, entry.offset, 32'h0, 4'(1 << b), rdata, error);
    expect_read(entry.offset, entry.writable & ~lane, $sformatf("%s zeros through strobe %0d",
                                                                  entry.name, b));
  end
  master.transfer(1, entry.offset, 32'h0, 4'h0, rdata, error);
  expect_read(entry.offset, entry.writable & ~byte_mask(4'h8), {entry.name, " no strobe"});
  master.transfer(1, entry.offset, entry.reset, 4'hF, rdata, error);
  expect_read(entry.offset, entry.reset, {entry.name, " back to reset"});
endtask

task automatic header_ro(header_reg_t entry);
  bit [31:0] first_read;
  bit [31:0] second_read;
  read(entry.offset, first_read);
  for (int strb = 0; strb < 16; strb++) begin
    master.transfer(1, entry.offset, 32'hFFFF_FFFF, 4'(strb), rdata, error);
    check(!error, {entry.name, " write answers without error"});
    master.transfer(1, entry.offset, 32'h0, 4'(strb), rdata, error);
  end
  read(entry.offset, second_read);
  check(!error && second_read == first_read, $sformatf("%s ignores writes: 0x%08h then 0x%08h", entry.name,
                                             first_read, second_read));
endtask

task automatic header_access_types();
  foreach (header_regs[i]) begin
    case (header_regs[i].access)
      "SH", "RW": header_rw(header_regs[i]);
      "RO":       header_ro(header_regs[i]);
      "W1C": begin
        master.transfer(1, header_regs[i].offset, 32'hFFFF_FFFF, 4'hF, rdata, error);
        expect_read(header_regs[i].offset, 0, {header_regs[i].name, " cannot be set by software"});
      end
      default: ;
    endcase
  end
endtask

// CTRL ACTIONS
task automatic header_ctrl();
  bit [3:0] arm_lanes;
  bit [3:0] disarm_lanes;
  for (int b = 0; b < 4; b++) begin
    arm_lanes[b]    = |(header_arm_bit & byte_mask(4'(1 << b)));
    disarm_lanes[b] = |(header_disarm_bit & byte_mask(4'(1 << b)));
  end
  for (int b = 0; b < 4; b++) begin
    master.transfer(1, header_ctrl_offset, header_arm_bit, 4'(1 << b), rdata, error);
    check(!error && master.last_commit == arm_lanes[b] && !master.last_disarm, $sformatf(
          "ARM bit through strobe %0d: commit %0d", b, master.last_commit));
    master.transfer(1, header_ctrl_offset, header_disarm_bit, 4'(1 << b), rdata, error);
    check(!error && master.last_disarm == disarm_lanes[b] && !master.last_commit, $sformatf(
          "DISARM bit through strobe %0d: disarm %0d", b, master.last_disarm));
  end
  master.transfer(1, header_ctrl_offset, header_arm_bit | header_disarm_bit, 4'hF, rdata, error);
  check(master.last_disarm && !master.last_commit, "ARM with DISARM acts as DISARM");
  expect_read(header_ctrl_offset, 0, "CTRL reads 0");
endtask

// W1C BITS SET BY HARDWARE
task automatic header_set_w1c();
  master.transfer(1, header_illegal_offset, header_illegal_value, 4'hF, rdata, error);
  master.transfer(1, header_ctrl_offset, header_arm_bit, 4'hF, rdata, error);
  check(!master.last_commit, "commit after the illegal write is refused");
  @(negedge clk);
  overrun        = 1;
  single_trigger = 1;
  @(negedge clk);
  overrun        = 0;
  single_trigger = 0;
endtask

task automatic header_w1c();
  bit [31:0] lane;
  header_set_w1c();
  foreach (header_regs[i]) begin
    if (header_regs[i].access == "W1C") begin
      expect_read(header_regs[i].offset, header_regs[i].writable, {
                  header_regs[i].name, " set by hardware"});
    end
  end
  expect_read(header_offset("ERROR_ADDR"), header_illegal_offset,
              "ERROR_ADDR names the illegal write");
  foreach (header_regs[i]) begin
    if (header_regs[i].access != "W1C") continue;
    for (int b = 0; b < 4; b++) begin
      lane = byte_mask(4'(1 << b));
      header_set_w1c();
      master.transfer(1, header_regs[i].offset, 32'hFFFF_FFFF, 4'(1 << b), rdata, error);
      expect_read(header_regs[i].offset, header_regs[i].writable & ~lane, $sformatf(
                  "%s ones through strobe %0d clear that byte", header_regs[i].name, b));
    end
    master.transfer(1, header_regs[i].offset, 32'hFFFF_FFFF, 4'hF, rdata, error);
    expect_read(header_regs[i].offset, 0, {header_regs[i].name, " cleared"});
  end
endtask

// RESERVED BITS OF READ-ONLY REGISTERS
// Every status input is driven to ones, so any bit outside the header's fields would show.
task automatic header_ro_reserved();
  bit [31:0] data;
  arm_state   = ARM_ARMED;
  seq_state   = '1;
  overrun     = 0;
  trig_count  = '1;
  last_record = '1;
  last_valid  = 1;
  rearm_ts    = '1;
  rearm_valid = 1;
  slot_run    = '1;
  read(header_offset("LAST_TS_LO"), data);
  read(header_offset("REARM_TS_LO"), data);
  for (int pass = 0; pass < 2; pass++) begin
    foreach (header_regs[i]) begin
      if (header_regs[i].access != "RO") continue;
      read(header_regs[i].offset, data);
      check(!error && (data & ~header_regs[i].fields) == 0, $sformatf(
            "%s reserved bits read 0 (0x%08h, fields 0x%08h)", header_regs[i].name, data,
            header_regs[i].fields));
    end
    arm_state = ARM_DONE;
  end
  clear_inputs();
endtask

// FIELD IDS
task automatic header_field_ids();
  bit defined;
  for (int id = 0; id < 64; id++) begin
    defined = header_field_defined.exists(id);
    master.transfer(1, header_field_offset, (32'(id) << header_field_shift) & header_field_mask,
                    4'hF, rdata, error);
    master.transfer(1, header_ctrl_offset, header_arm_bit, 4'hF, rdata, error);
    check(master.last_commit == defined, $sformatf(
          "field id %0d: commit %0d, header defines it %0d", id, master.last_commit, defined));
    if (!defined) begin
      expect_read(header_offset("ERROR_ADDR"), header_field_offset, $sformatf(
                  "field id %0d refused at its register", id));
    end
  end
  master.transfer(1, header_field_offset, 32'h0, 4'hF, rdata, error);
endtask

task automatic header_check(string path);
  header_load(path);
  if (header_regs.size() == 0) return;
  header_reset_values("after reset");
  header_unmapped();
  header_reset_values("after writes outside the table");
  header_access_types();
  header_ctrl();
  header_ro_reserved();
  apply_reset(2);
  @(negedge clk);
  header_w1c();
  apply_reset(2);
  @(negedge clk);
  header_field_ids();
  apply_reset(2);
  @(negedge clk);
  header_reset_values("after a second reset");
endtask
