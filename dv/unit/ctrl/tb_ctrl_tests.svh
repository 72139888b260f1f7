// register map model, written from the interface manual
typedef enum {
  ACCESS_RO,
  ACCESS_RW,
  ACCESS_WO,
  ACCESS_W1C,
  ACCESS_RWS,
  ACCESS_RWE
} access_e;

typedef struct {
  logic [19:0] address;
  string name;
  access_e access;
  logic [31:0] reset;
  logic [31:0] mask;
  logic [31:0] legal;
} reg_t;

reg_t map[$];

function automatic void add_reg(input logic [19:0] address, input string name,
                                input access_e access, input logic [31:0] reset,
                                input logic [31:0] mask, input logic [31:0] legal);
  reg_t entry;
  entry.address = address;
  entry.name = name;
  entry.access = access;
  entry.reset = reset;
  entry.mask = mask;
  entry.legal = legal;
  map.push_back(entry);
endfunction

function automatic void build_map();
  map.delete();
  add_reg(20'h00000, "VERSION", ACCESS_RO, 32'h100, '0, '0);
  add_reg(20'h00004, "BUILD", ACCESS_RO, 32'h824, '0, '0);
  add_reg(20'h00008, "STATUS", ACCESS_RO, 32'h0, '0, '0);
  add_reg(20'h00010, "CTRL", ACCESS_RW, 32'h0, 32'h0303, 32'h0);
  add_reg(20'h00020, "IRQ_STATUS", ACCESS_W1C, 32'h0, 32'h0, '0);
  add_reg(20'h00024, "IRQ_ENABLE", ACCESS_RW, 32'h0, 32'hFFF, '0);
  add_reg(20'h00028, "IRQ_RAW", ACCESS_RO, 32'h0, '0, '0);
  add_reg(20'h00030, "CELL_PENDING_MAP", ACCESS_RO, 32'h0, '0, '0);
  add_reg(20'h00034, "CELL_LOST_MAP", ACCESS_RO, 32'h0, '0, '0);
  add_reg(20'h00040, "FFT_WINDOW", ACCESS_RW, 32'd3379200, 32'hFFFF_FFFF, '0);
  add_reg(20'h00044, "FFT_BUSY", ACCESS_RO, 32'h0, '0, '0);
  add_reg(20'h00048, "FFT_BUSY_PEAK", ACCESS_RO, 32'h0, '0, '0);
  add_reg(20'h0004C, "FFT_WINDOWS", ACCESS_RO, 32'h0, '0, '0);
  add_reg(20'h00050, "SEQ_NEXT", ACCESS_RO, 32'h0, '0, '0);
  add_reg(20'h00060, "CP_CFG", ACCESS_RW, 32'h27B3_4000, 32'hFFFF_FFFF, '0);
  add_reg(20'h00100, "RING_BASE_LO", ACCESS_RW, 32'h0, 32'hFFFF_FFC0, '0);
  add_reg(20'h00104, "RING_BASE_HI", ACCESS_RW, 32'h0, 32'hFF, '0);
  add_reg(20'h00108, "RING_SIZE", ACCESS_RW, 32'd16, 32'hFFFF, '0);
  add_reg(20'h0010C, "RING_WR", ACCESS_RO, 32'h0, '0, '0);
  add_reg(20'h00110, "RING_RD", ACCESS_RW, 32'h0, 32'hFFFF, '0);
  add_reg(20'h00114, "RING_CTRL", ACCESS_RW, 32'h0, 32'h1, '0);
  add_reg(20'h00118, "RING_STATUS", ACCESS_RO, 32'h0, '0, '0);
  add_reg(20'h0011C, "RING_CLEAR", ACCESS_WO, 32'h0, '0, '0);
  add_reg(20'h00120, "RING_FULL_DROPS", ACCESS_RO, 32'h0, '0, '0);
  add_reg(20'h00124, "RING_STOP_DROPS", ACCESS_RO, 32'h0, '0, '0);
  add_reg(20'h00128, "RING_QUEUE_DROPS", ACCESS_RO, 32'h0, '0, '0);
  add_reg(20'h00140, "SNAP_ADDR_LO", ACCESS_RW, 32'h0, 32'hFFFF_FFC0, '0);
  add_reg(20'h00144, "SNAP_ADDR_HI", ACCESS_RW, 32'h0, 32'hFF, '0);
  add_reg(20'h00148, "SNAP_CTRL", ACCESS_RW, 32'h0, 32'hF, '0);
  add_reg(20'h0014C, "SNAP_REQ", ACCESS_WO, 32'h0, '0, '0);
  add_reg(20'h00150, "SNAP_STATUS", ACCESS_RO, 32'h0, '0, '0);
  for (int carrier = 0; carrier < NUM_CARRIERS; carrier++) begin
    logic [19:0] base;
    base = 20'h01000 + 20'h1000 * carrier;
    add_reg(base + 20'h000, "CAR_BW", ACCESS_RWE, 32'h0, 32'h7, '0);
    add_reg(base + 20'h004, "CAR_PRELOAD_LO", ACCESS_RWE, 32'h0, 32'hFFFF_FFFF, '0);
    add_reg(base + 20'h008, "CAR_PRELOAD_HI", ACCESS_RWE, 32'h0, 32'hFFFF, '0);
    add_reg(base + 20'h00C, "CAR_STATUS", ACCESS_RO, 32'h0, '0, '0);
    add_reg(base + 20'h010, "CAR_INDEX_LO", ACCESS_RO, 32'h0, '0, '0);
    add_reg(base + 20'h014, "CAR_INDEX_HI", ACCESS_RO, 32'h0, '0, '0);
    add_reg(base + 20'h018, "CAR_FRAMES", ACCESS_RO, 32'h0, '0, '0);
    add_reg(base + 20'h020, "SEARCH_CFG", ACCESS_RWS, 32'h21, 32'hF1, '0);
    add_reg(base + 20'h024, "DETECT_THRESHOLD", ACCESS_RWS, 32'h1D80, 32'hFF_FFFF, '0);
    add_reg(base + 20'h028, "CONFIRM_CFG", ACCESS_RWS, 32'h1400_0082, 32'hFF33_00F3, '0);
    add_reg(base + 20'h02C, "SSS_THRESHOLD", ACCESS_RWS, 32'h200, 32'hFFFF, '0);
    add_reg(base + 20'h030, "BACKOFF", ACCESS_RWS, 32'h0, 32'hFF, '0);
    add_reg(base + 20'h034, "DL_MASK", ACCESS_RWS, 32'h21, 32'h3FF, '0);
    add_reg(base + 20'h038, "SSS_CFG", ACCESS_RWS, 32'h1, 32'h1, '0);
    add_reg(base + 20'h040, "DLL_ACQ", ACCESS_RWS, 32'h0800_4000, 32'hFFFF_FFFF, '0);
    add_reg(base + 20'h044, "DLL_TRK", ACCESS_RWS, 32'h0080_1000, 32'hFFFF_FFFF, '0);
    add_reg(base + 20'h048, "FLL_ACQ", ACCESS_RWS, 32'h0800_4000, 32'hFFFF_FFFF, '0);
    add_reg(base + 20'h04C, "FLL_TRK", ACCESS_RWS, 32'h0100_1000, 32'hFFFF_FFFF, '0);
    add_reg(base + 20'h050, "LOCK_WINDOWS", ACCESS_RWS, 32'h2814, 32'hFFFF, '0);
    add_reg(base + 20'h054, "LOCK_ERRORS", ACCESS_RWS, 32'h0083_0010, 32'hFFFF_FFFF, '0);
    add_reg(base + 20'h058, "LOCK_SINR", ACCESS_RWS, 32'h0, 32'hFFFF, '0);
    add_reg(base + 20'h060, "FIRSTPATH_CFG", ACCESS_RWS, 32'h4020, 32'hFFFF, '0);
    add_reg(base + 20'h064, "NOISE_CFG", ACCESS_RWS, 32'h20, 32'hFF, '0);
    for (int word = 0; word < 8; word++) begin
      add_reg(base + 20'h080 + 4 * word, "PPS", ACCESS_RO, 32'h0, '0, '0);
    end
    for (int antenna = 0; antenna < 2; antenna++) begin
      for (int word = 0; word < 4; word++) begin
        add_reg(base + 20'h100 + 20'h10 * antenna + 4 * word, "STREAM", ACCESS_RO, 32'h0, '0, '0);
      end
    end
    for (int word = 0; word < 5; word++) begin
      add_reg(base + 20'h140 + 4 * word, "COUNTER", ACCESS_RO, 32'h0, '0, '0);
    end
  end
  for (int cell_number = 0; cell_number < 16; cell_number++) begin
    logic [19:0] base;
    base = 20'h04000 + 20'h40 * cell_number;
    add_reg(base + 20'h00, "CELL_STATUS", ACCESS_RO, 32'h0, '0, '0);
    add_reg(base + 20'h04, "CELL_TIMING_LO", ACCESS_RO, 32'h0, '0, '0);
    add_reg(base + 20'h08, "CELL_TIMING_HI", ACCESS_RO, 32'h0, '0, '0);
    add_reg(base + 20'h0C, "CELL_FREQ", ACCESS_RO, 32'h0, '0, '0);
    add_reg(base + 20'h10, "SEED_TIMING_LO", ACCESS_RW, 32'h0, 32'hFFFF_FFFF, '0);
    add_reg(base + 20'h14, "SEED_TIMING_HI", ACCESS_RW, 32'h0, 32'hFF_FFFF, '0);
    add_reg(base + 20'h18, "SEED_FREQ", ACCESS_RW, 32'h0, 32'hFFFF_FFFF, '0);
    add_reg(base + 20'h1C, "SEED_CFG", ACCESS_RW, 32'h0, 32'h03FF_07FF, '0);
    add_reg(base + 20'h20, "CELL_CMD", ACCESS_WO, 32'h0, '0, '0);
    add_reg(base + 20'h24, "CELL_CMD_STATUS", ACCESS_RO, 32'h0, '0, '0);
  end
endfunction

// a legal value for a writable register, random within the field ranges
function automatic logic [31:0] legal_value(input reg_t entry);
  logic [31:0] value;
  value = $urandom & entry.mask;
  case (entry.name)
    "CTRL": value = 32'h0;
    "FFT_WINDOW": value = 32'd1024 + ($urandom % 100000);
    "RING_SIZE": value = 32'd2 + ($urandom % 65534);
    "CP_CFG": value = (value & 32'hFFFF_0000) | (1 + $urandom % 32768);
    "RING_RD": value = $urandom % 16;
    "RING_CTRL": value = 32'h0;
    "SNAP_CTRL": value = $urandom % 16;
    "CAR_BW": value = $urandom % 6;
    "SEARCH_CFG": value = (value & 32'h1) | ((2 + $urandom % 7) << 4);
    "CONFIRM_CFG":
    value = (1 + $urandom % 2) | ((1 + $urandom % 14) << 4) | (($urandom % 3) << 16) |
          (($urandom % 3) << 20) | ((1 + $urandom % 255) << 24);
    "LOCK_WINDOWS": value = (1 + $urandom % 255) | ((1 + $urandom % 255) << 8);
    "SEED_FREQ": value = $signed(($urandom % 4128768)) - 32'sd2097152;
    "SEED_CFG": value = (value & 32'h03FF_0600) | ($urandom % 504);
    default: ;
  endcase
  return value;
endfunction

// test: every register's reset value, access type, range and slave errors
task automatic test_regs();
  logic [31:0] data;
  logic [ 1:0] response;
  logic [31:0] written  [int];
  build_map();

  // first cycle after reset: the address handshake is taken at once
  @(negedge clk);
  rst_n = 1'b0;
  idle_inputs();
  cycles(4);
  s_axil_arvalid = 1'b1;
  s_axil_araddr  = 20'h00000;
  check(!s_axil_arready && !s_axil_awready && !s_axil_wready, "ready in reset");
  rst_n = 1'b1;
  @(negedge clk);
  check(regs.ar_valid_q, "address taken at the first edge after reset");
  s_axil_arvalid = 1'b0;
  s_axil_rready  = 1'b1;
  while (!s_axil_rvalid) @(negedge clk);
  check_equal(s_axil_rdata, 32'h100, "VERSION in the first access after reset");
  @(negedge clk);
  s_axil_rready = 1'b0;
  check_equal(regs_cp_rho, 16'h4000, "rho after reset");
  check_equal(regs_cp_prefix_bias, 16'h27B3, "prefix bias after reset");
  check_equal(regs_sss_smooth, 2'b11, "smoothing after reset");

  // reset values
  foreach (map[index]) begin
    axil_read(map[index].address, data, response);
    if (map[index].access == ACCESS_WO) begin
      check(response == 2'b00 && data == 0, {map[index].name, " reads zero"});
    end else begin
      check(response == 2'b00, {map[index].name, " read refused"});
      check_equal(data, map[index].reset, $sformatf(
                  "%s at 0x%05h reset", map[index].name, map[index].address));
    end
  end

  // writes: read-only refused, writable kept within their masks
  foreach (map[index]) begin
    logic [31:0] value;
    case (map[index].access)
      ACCESS_RO: begin
        axil_write(map[index].address, $urandom, 4'hF, response);
        check(response == 2'b10, {map[index].name, " write to read-only accepted"});
      end
      ACCESS_RW, ACCESS_RWS, ACCESS_RWE: begin
        value = legal_value(map[index]);
        axil_write(map[index].address, value | ~map[index].mask, 4'hF, response);
        if (map[index].name == "SEED_FREQ" || map[index].name == "SEED_CFG" ||
              map[index].name == "FFT_WINDOW") begin
          axil_write(map[index].address, value, 4'hF, response);
        end
        check(response == 2'b00, {map[index].name, " legal write refused"});
        written[index] = value & map[index].mask;
      end
      default: ;
    endcase
  end
  foreach (written[index]) begin
    axil_read(map[index].address, data, response);
    check_equal(data, written[index], {map[index].name, " read back"});
  end

  // the correlator and detector settings at their ports, carriers stopped so shadows follow
  foreach (written[index]) begin
    if (map[index].name == "CP_CFG") begin
      check_equal(regs_cp_rho, written[index][15:0], "rho port");
      check_equal(regs_cp_prefix_bias, written[index][31:16], "prefix bias port");
    end
    if (map[index].name == "SSS_CFG") begin
      check_equal(regs_sss_smooth[map[index].address[13:12]-1], written[index][0],
                  "smoothing port");
    end
  end

  // field ranges refuse the whole write
  begin
    int checked;
    logic [19:0] address;
    logic [31:0] prior;
    logic [19:0] bad_address[$];
    logic [31:0] bad_value[$];
    bad_address.push_back(20'h01020);
    bad_value.push_back(32'h11);
    bad_address.push_back(20'h01020);
    bad_value.push_back(32'h91);
    bad_address.push_back(20'h01028);
    bad_value.push_back(32'h1400_0040);
    bad_address.push_back(20'h01028);
    bad_value.push_back(32'h1400_0043);
    bad_address.push_back(20'h01028);
    bad_value.push_back(32'h1400_00F2);
    bad_address.push_back(20'h01028);
    bad_value.push_back(32'h1400_0002);
    bad_address.push_back(20'h01028);
    bad_value.push_back(32'h1403_0042);
    bad_address.push_back(20'h01028);
    bad_value.push_back(32'h1430_0042);
    bad_address.push_back(20'h01028);
    bad_value.push_back(32'h0000_0042);
    bad_address.push_back(20'h01050);
    bad_value.push_back(32'h0000_2800);
    bad_address.push_back(20'h01050);
    bad_value.push_back(32'h0000_0014);
    bad_address.push_back(20'h01000);
    bad_value.push_back(32'h6);
    bad_address.push_back(20'h00040);
    bad_value.push_back(32'd1023);
    bad_address.push_back(20'h00108);
    bad_value.push_back(32'd1);
    bad_address.push_back(20'h00060);
    bad_value.push_back(32'h1234_0000);
    bad_address.push_back(20'h00060);
    bad_value.push_back(32'h0000_8001);
    bad_address.push_back(20'h00060);
    bad_value.push_back(32'hFFFF_FFFF);
    bad_address.push_back(20'h04018);
    bad_value.push_back(32'h0020_0000);
    bad_address.push_back(20'h04018);
    bad_value.push_back(32'hFFDF_FFFF);
    bad_address.push_back(20'h0401C);
    bad_value.push_back(32'd504);
    bad_address.push_back(20'h04020);
    bad_value.push_back(32'h10);
    foreach (bad_address[index]) begin
      address = bad_address[index];
      axil_read(address, prior, response);
      axil_write(address, bad_value[index], 4'hF, response);
      check(response == 2'b10, $sformatf(
            "out of range 0x%08h to 0x%05h accepted", bad_value[index], address));
      axil_read(address, data, response);
      if (address != 20'h04020) check_equal(data, prior, "refused write changed the register");
    end

    // rho at both ends of its range
    write_ok(20'h00060, 32'hFFFF_0001);
    check_equal(regs_cp_rho, 16'd1, "smallest rho");
    check_equal(regs_cp_prefix_bias, 16'hFFFF, "largest prefix bias");
    write_ok(20'h00060, 32'h0000_8000);
    check_equal(regs_cp_rho, 16'd32768, "largest rho");
    check_equal(regs_cp_prefix_bias, 16'h0, "smallest prefix bias");

    // ring read pointer beyond the ring size
    write_ok(20'h00108, 32'd8);
    axil_write(20'h00110, 32'd8, 4'hF, response);
    check(response == 2'b10, "RING_RD beyond RING_SIZE accepted");
    write_ok(20'h00110, 32'd7);
  end

  // partial strobes, absent regions and reserved offsets
  begin
    logic [19:0] absent[$];
    axil_write(20'h00024, 32'h5, 4'h1, response);
    check(response == 2'b10, "partial strobe accepted");
    axil_read(20'h00024, data, response);
    check(data == written[5], "partial strobe changed IRQ_ENABLE");
    absent = '{
        20'h0000C,
        20'h00054,
        20'h0012C,
        20'h00FFC,
        20'h0101C,
        20'h0103C,
        20'h010C0,
        20'h010C4,
        20'h01154,
        20'h03000,
        20'h04028,
        20'h0403C,
        20'h04400,
        20'h05000,
        20'h08A80,
        20'h09018,
        20'h10FA0,
        20'h20000,
        20'hFFFFC
    };
    foreach (absent[index]) begin
      axil_read(absent[index], data, response);
      check(response == 2'b10 && data == 0, $sformatf("read of 0x%05h accepted", absent[index]));
      axil_write(absent[index], 32'hFFFF_FFFF, 4'hF, response);
      check(response == 2'b10, $sformatf("write of 0x%05h accepted", absent[index]));
    end
  end

  // table windows: sss tables while no carrier is active, pilots only in free or pending
  begin
    write_ok(20'h08000, 32'h1234_5678);
    axil_write(20'h08A7C, 32'hFFFF_FFFF, 4'hF, response);
    check(response == 2'b00, "word 1 of candidate 335 refused");
    write_ok(20'h09014, 32'h0ABC_DEF0);
    axil_read(20'h08000, data, response);
    check(response == 2'b00 && data == 32'h1234_5678, "candidate table read back");
    axil_read(20'h08A7C, data, response);
    check(response == 2'b00 && data == 32'h3FFF_FFFF, "reserved bits written zero");
    axil_read(20'h09014, data, response);
    check(response == 2'b00 && data == 32'h0ABC_DEF0, "sign table read back");
    write_ok(20'h1F3E4, 32'hBEEF_0002);
    axil_read(20'h1F3E4, data, response);
    check(response == 2'b00 && data == 32'hBEEF_0002, "pilot word 999 of cell 15");
    tbl_stall = 1000;
    axil_read(20'h08000, data, response);
    check(response == 2'b10 && data == 0, "table that does not answer");
    tbl_stall = 1;
    write_ok(20'h00010, 32'h1);
    axil_write(20'h08000, 32'h1, 4'hF, response);
    check(response == 2'b10, "candidate write with a carrier active accepted");
    axil_read(20'h09000, data, response);
    check(response == 2'b10, "sign read with a carrier active accepted");
    write_ok(20'h00010, 32'h101);
    write_ok(20'h08000, 32'h1);
    write_ok(20'h00010, 32'h0);
  end

  // wo registers and write-first order of a read and a write in one cycle
  begin
    logic [ 1:0] write_response;
    logic [31:0] read_data;
    logic [ 1:0] read_response;
    axil_stall = 0;
    fork
      axil_write(20'h00024, 32'hABC, 4'hF, write_response);
      axil_read(20'h00024, read_data, read_response);
    join
    check(read_data == 32'hABC, "read in the cycle of a write of the same address");
    axil_stall = 3;
  end
endtask

// test: shadows follow until the frame counter runs, then load at the wrap only
task automatic test_shadow();
  logic [31:0] data;
  logic [ 1:0] response;
  write_ok(car_reg(0, 16'h02C), 32'h111);
  cycles(2);
  check_equal(regs_shadow[0][SHADOW_SSS_THRESHOLD], 32'h111, "active follows while stopped");
  write_ok(car_reg(1, 16'h038), 32'h0);
  cycles(2);
  check_equal(regs_sss_smooth, 2'b01, "smoothing follows while stopped");
  write_ok(car_reg(1, 16'h038), 32'h1);
  cycles(2);
  check_equal(regs_sss_smooth, 2'b11, "smoothing follows back while stopped");
  tb_running[0] = 1'b1;
  write_ok(car_reg(0, 16'h02C), 32'h222);
  cycles(5);
  check_equal(regs_shadow[0][SHADOW_SSS_THRESHOLD], 32'h111, "active held while running");
  wrap_request[0] = 1'b1;
  cycles(3);
  check_equal(regs_shadow[0][SHADOW_SSS_THRESHOLD], 32'h222, "active loaded at the wrap");

  // a write performed in the wrap cycle applies at the next wrap
  begin
    wrap_on_write[0] = 1'b1;
    axil_write(car_reg(0, 16'h02C), 32'h333, 4'hF, response);
    check(!wrap_on_write[0], "wrap placed in the write cycle");
    cycles(3);
    check_equal(regs_shadow[0][SHADOW_SSS_THRESHOLD], 32'h222, "write in the wrap cycle taken");
    axil_read(car_reg(0, 16'h02C), data, response);
    check_equal(data, 32'h333, "written copy reads back at once");
    wrap_request[0] = 1'b1;
    cycles(3);
    check_equal(regs_shadow[0][SHADOW_SSS_THRESHOLD], 32'h333, "applied at the next wrap");
  end

  // carrier 1 is not affected by carrier 0's wrap
  tb_running[1] = 1'b1;
  write_ok(car_reg(1, 16'h030), 32'h55);
  wrap_request[0] = 1'b1;
  cycles(3);
  check_equal(regs_shadow[1][SHADOW_BACKOFF], 32'h0, "other carrier's wrap applied");
  wrap_request[1] = 1'b1;
  cycles(3);
  check_equal(regs_shadow[1][SHADOW_BACKOFF], 32'h55, "own wrap applied");

  // smoothing takes its carrier's wrap only
  write_ok(car_reg(0, 16'h038), 32'h0);
  cycles(5);
  check_equal(regs_sss_smooth, 2'b11, "smoothing held while running");
  axil_read(car_reg(0, 16'h038), data, response);
  check_equal(data, 32'h0, "smoothing written copy reads back at once");
  wrap_request[1] = 1'b1;
  cycles(3);
  check_equal(regs_sss_smooth, 2'b11, "smoothing loaded at the other carrier's wrap");
  wrap_request[0] = 1'b1;
  cycles(3);
  check_equal(regs_sss_smooth, 2'b10, "smoothing loaded at its own wrap");

  // a smoothing write in the wrap cycle applies at the next wrap
  wrap_on_write[1] = 1'b1;
  axil_write(car_reg(1, 16'h038), 32'h0, 4'hF, response);
  check(!wrap_on_write[1], "wrap placed in the smoothing write cycle");
  cycles(3);
  check_equal(regs_sss_smooth[1], 1'b1, "smoothing write in the wrap cycle taken");
  wrap_request[1] = 1'b1;
  cycles(3);
  check_equal(regs_sss_smooth[1], 1'b0, "smoothing applied at the next wrap");

  // CP_CFG is not shadowed, so a write reaches the correlator without a wrap
  write_ok(20'h00060, 32'h1111_2222);
  check_equal(regs_cp_rho, 16'h2222, "rho applied at once while running");
  check_equal(regs_cp_prefix_bias, 16'h1111, "prefix bias applied at once while running");
endtask

// test: interrupt status, enables, raw bits and meetings
task automatic test_irq();
  logic [31:0] data;
  logic [ 1:0] response;
  read_ok(20'h00028, data);
  check_equal(data, 0, "raw after reset");
  check(!irq, "irq after reset");

  // two events in one cycle set both bits
  @(negedge clk);
  tb_irq_drop = 1'b1;
  tb_pps = 2'b11;
  @(negedge clk);
  tb_irq_drop = 1'b0;
  tb_pps = 2'b00;
  read_ok(20'h00028, data);
  check_equal(data, 32'h380, "raw after two events in one cycle");
  read_ok(20'h00020, data);
  check_equal(data, 0, "status without enables");
  check(!irq, "irq without enables");
  write_ok(20'h00024, 32'h100);
  cycles(1);
  check(irq, "irq with one enabled bit set");
  read_ok(20'h00020, data);
  check_equal(data, 32'h100, "status is raw and enable");

  // w1c clears the raw bit whatever the enable
  write_ok(20'h00020, 32'h080);
  read_ok(20'h00028, data);
  check_equal(data, 32'h300, "w1c of a disabled bit");
  write_ok(20'h00020, 32'h100);
  cycles(1);
  check(!irq, "irq after clear");

  // an event in the cycle of a clear of the same bit leaves it set
  begin
    logic [1:0] write_response;
    fork
      axil_write(20'h00020, 32'h200, 4'hF, write_response);
      begin
        while (!(regs.do_write)) @(negedge clk);
        tb_pps[1] = 1'b1;
        @(negedge clk);
        tb_pps[1] = 1'b0;
      end
    join
    read_ok(20'h00028, data);
    check_equal(data[9], 1, "event and clear in one cycle");
  end

  // replica ready rises once, absent sources never set
  tb_replica_ready = 1'b1;
  tb_eq_drop = 1'b1;
  cycles(2);
  tb_eq_drop = 1'b0;
  read_ok(20'h00028, data);
  check_equal(data[11], 1, "replica ready event");
  check_equal(data[10], 0, "equalizer source absent on the scanner");
  write_ok(20'h00020, 32'hFFF);
  read_ok(20'h00028, data);
  check_equal(data, 0, "clear of every bit");
  read_ok(20'h00008, data);
  check_equal(data, 1, "STATUS.REPLICA_READY");
endtask

// firmware helpers
task automatic cell_command(input int carrier, input int entry, input int op, input int gen,
                            output logic [31:0] status);
  logic [1:0] response;
  axil_write(cell_reg(carrier, entry, 16'h20), (gen << 4) | op, 4'hF, response);
  check(response == 2'b00, "CELL_CMD refused");
  read_ok(cell_reg(carrier, entry, 16'h24), status);
endtask

task automatic seed_values(input int carrier, input int entry, input int cell_id,
                           input longint frame_start, input int freq, input bit extended_cp,
                           input bit tdd, input int mask);
  write_ok(cell_reg(carrier, entry, 16'h10), frame_start[31:0]);
  write_ok(cell_reg(carrier, entry, 16'h14), frame_start[47:32]);
  write_ok(cell_reg(carrier, entry, 16'h18), freq);
  write_ok(cell_reg(carrier, entry, 16'h1C),
           cell_id | (extended_cp << 9) | (tdd << 10) | (mask << 16));
endtask

function automatic logic [31:0] status_word(input int result, input int op, input int reason);
  return result | (op << 2) | (reason << 4);
endfunction

function automatic int gen_of(input int carrier, input int entry);
  return table_entries[8*carrier+entry].gen;
endfunction

function automatic hoh_cell_state_e state_of(input int carrier, input int entry);
  return table_entries[8*carrier+entry].state;
endfunction

task automatic enable_carriers(input logic [1:0] mask);
  write_ok(20'h00010, mask);
endtask

// hold the next write until a condition: the previous write's response is kept back
task automatic held_write_begin(input logic [19:0] address, input logic [31:0] data);
  write_ok(20'h00024, 32'h0);
  s_axil_awvalid = 1'b1;
  s_axil_awaddr  = 20'h00024;
  s_axil_wvalid  = 1'b1;
  s_axil_wdata   = 32'h0;
  s_axil_wstrb   = 4'hF;
  while (!(s_axil_awready && s_axil_wready)) @(negedge clk);
  @(negedge clk);
  s_axil_awvalid = 1'b0;
  s_axil_wvalid  = 1'b0;
  while (!s_axil_bvalid) @(negedge clk);
  check(s_axil_awready && s_axil_wready, "channels free while the response is held");
  s_axil_awvalid = 1'b1;
  s_axil_awaddr  = address;
  s_axil_wvalid  = 1'b1;
  s_axil_wdata   = data;
  @(negedge clk);
  s_axil_awvalid = 1'b0;
  s_axil_wvalid  = 1'b0;
endtask

// release the held write so that its command reaches the table in two cycles
task automatic held_write_release();
  s_axil_bready = 1'b1;
  @(negedge clk);
  s_axil_bready = 1'b0;
  while (!s_axil_bvalid) @(negedge clk);
  s_axil_bready = 1'b1;
  @(negedge clk);
  s_axil_bready = 1'b0;
endtask

task automatic expect_status(input int carrier, input int entry, input logic [31:0] expected,
                             input string message);
  logic [31:0] status;
  read_ok(cell_reg(carrier, entry, 16'h24), status);
  check_equal(status, expected, message);
endtask

task automatic seed_to_track(input int carrier, input int entry, input int cell_id,
                             input longint frame_start, input bit extended_cp,
                             input int freq = 0);
  logic [31:0] status;
  seed_values(carrier, entry, cell_id, frame_start, freq, extended_cp, 1'b0, 10'h3FF);
  cell_command(carrier, entry, 1, gen_of(carrier, entry), status);
  check_equal(status, status_word(1, 1, 0), "seed accepted");
  cell_command(carrier, entry, 2, gen_of(carrier, entry), status);
  check_equal(status, status_word(1, 2, 0), "table-ready accepted");
endtask

// loads offered to the loops, with the index of the cycle they were taken
longint loaded_frame[int];
longint loaded_index[int];
always @(posedge clk) begin
  if (rst_n && load_valid && tb_load_ready) begin
    loaded_frame[8*load_carrier+load_entry] = load_frame_start;
    loaded_index[8*load_carrier+load_entry] = tb_index[load_carrier];
  end
end

// test: the loops get the frame that holds the first slot the scheduler can measure, the
// named frame when it has not begun one slot after the index, otherwise the frame in progress
task automatic test_load_frame();
  longint frame;
  longint slot;
  longint named[6];
  enable_carriers(2'b01);
  tb_bw[0] = BW_20M;
  frame = 20 * bw_slot_samples(BW_20M);
  slot = bw_slot_samples(BW_20M);
  index_load[0] = 48'hFFFF_FFFF_0000;
  tb_run[0] = 1'b1;
  tb_running[0] = 1'b1;
  cycles(4);

  // frame starts against the index: long past, within the next slot, later in this frame,
  // several frames ahead, and the last slot of a frame in progress
  named[0] = -3 * frame - 5000;
  named[1] = 2000;
  named[2] = 100000;
  named[3] = 5 * frame + 777;
  named[4] = -(19 * slot + 1000);
  named[5] = -1000 * frame + 40000;
  for (int entry = 0; entry < 6; entry++) begin
    longint mark;
    longint start;
    longint expected;
    longint distance;
    start = wrap48(tb_index[0] + named[entry]);
    seed_to_track(0, entry, 40 + entry, start, 1'b0);
    while (!loaded_frame.exists(entry)) @(negedge clk);

    // the index of the load differs from the one of the decision by a few samples only, and
    // every named start lies far from the boundaries of the rule
    mark = loaded_index[entry] + slot;
    distance = signed48(mark - start);
    if (distance < 0) expected = start - ((-distance) / frame) * frame;
    else expected = mark - distance % frame;
    check_equal(loaded_frame[entry], wrap48(expected),
                $sformatf("frame start loaded for a named start %0d samples from the index",
                          named[entry]));
  end
endtask

// test: with a downlink mask the loops get the next frame once the mark lies past the frame's
// last downlink slot, since the scheduler measures no slot of a masked subframe
task automatic test_load_frame_tdd();
  longint frame;
  longint slot;
  longint named[8];
  int mask[8];
  enable_carriers(2'b01);
  tb_bw[0] = BW_20M;
  frame = 20 * bw_slot_samples(BW_20M);
  slot = bw_slot_samples(BW_20M);
  index_load[0] = 48'h0000_7FFF_F000;
  tb_run[0] = 1'b1;
  tb_running[0] = 1'b1;
  cycles(4);

  // subframes 0 and 5: the index in slots 8, 10 and 11 of a frame, in slot 15 three frames
  // on, and a start ahead of the mark
  named[0] = -(8 * slot + 1000);
  mask[0] = 10'h021;
  named[1] = -(10 * slot + 2000);
  mask[1] = 10'h021;
  named[2] = -(11 * slot + 3000);
  mask[2] = 10'h021;
  named[3] = -(3 * frame + 15 * slot);
  mask[3] = 10'h021;
  named[4] = 100000;
  mask[4] = 10'h021;

  // subframes 0, 4, 5 and 9, downlink in subframe 1 only, and an empty mask
  named[5] = -(17 * slot + 1000);
  mask[5] = 10'h231;
  named[6] = -(2 * slot + 4000);
  mask[6] = 10'h002;
  named[7] = -(18 * slot + 500);
  mask[7] = 10'h000;

  for (int entry = 0; entry < 8; entry++) begin
    logic [31:0] status;
    longint mark;
    longint start;
    longint expected;
    longint distance;
    longint limit;
    int last;
    start = wrap48(tb_index[0] + named[entry]);
    seed_values(0, entry, 60 + entry, start, 0, 1'b1, 1'b1, mask[entry]);
    cell_command(0, entry, 1, gen_of(0, entry), status);
    check_equal(status, status_word(1, 1, 0), "seed accepted");
    cell_command(0, entry, 2, gen_of(0, entry), status);
    check_equal(status, status_word(1, 2, 0), "table-ready accepted");
    while (!loaded_frame.exists(entry)) @(negedge clk);

    last = 9;
    for (int subframe = 0; subframe < 10; subframe++) if (mask[entry][subframe]) last = subframe;
    limit = (2 * last + 2) * slot;
    mark = loaded_index[entry] + slot;
    distance = signed48(mark - start);
    if (distance < 0) expected = start - ((-distance) / frame) * frame;
    else if (distance % frame >= limit) expected = mark - distance % frame + frame;
    else expected = mark - distance % frame;
    check_equal(loaded_frame[entry], wrap48(expected),
                $sformatf("frame start loaded for mask %03x and a named start %0d samples from the index",
                          mask[entry], named[entry]));
  end
endtask

// test: command pipeline against hardware transitions on one entry
task automatic test_cmd_meet();
  logic [31:0] status;
  logic [31:0] data;
  int gen;

  // commands to a stopped carrier
  seed_values(0, 1, 100, 0, 0, 0, 0, 10'h3FF);
  cell_command(0, 1, 1, 0, status);
  check_equal(status, status_word(2, 1, 4), "seed of a stopped carrier");
  enable_carriers(2'b11);

  // seed, generation, state and identity rules
  cell_command(0, 1, 1, 3, status);
  check_equal(status, status_word(2, 1, 1), "seed with a wrong generation");
  cell_command(0, 1, 1, 0, status);
  check_equal(status, status_word(1, 1, 0), "seed accepted");
  check(state_of(0, 1) == CELL_PENDING, "seeded entry pending");
  cell_command(0, 1, 1, 0, status);
  check_equal(status, status_word(2, 1, 2), "seed of an entry not free");
  seed_values(0, 2, 100, 0, 0, 0, 0, 10'h3FF);
  cell_command(0, 2, 1, 0, status);
  check_equal(status, status_word(2, 1, 3), "seed of an identity in use");
  seed_values(1, 2, 100, 0, 0, 0, 0, 10'h3FF);
  cell_command(1, 2, 1, 0, status);
  check_equal(status, status_word(1, 1, 0), "same identity on the other carrier");
  cell_command(0, 3, 2, 0, status);
  check_equal(status, status_word(2, 2, 2), "table-ready outside pending");
  cell_command(0, 3, 3, 0, status);
  check_equal(status, status_word(2, 3, 2), "drop of a free entry");
  read_ok(car_reg(0, 16'h150), data);
  check_equal(data, 6, "COMMAND_REJECTS of carrier 0");

  // table-ready meets pending timeout: timeout first, table-ready rejected on generation
  write_ok(car_reg(0, 16'h028), 32'h0100_0042);
  tb_running[0]   = 1'b1;
  wrap_request[0] = 1'b1;
  cycles(3);
  tb_running[0] = 1'b0;
  check(state_of(0, 1) == CELL_FREE, "pending entry freed by a timeout of one frame");
  tb_running[0] = 1'b1;
  gen = gen_of(0, 2);
  seed_values(0, 2, 101, 0, 0, 0, 0, 10'h3FF);
  cell_command(0, 2, 1, gen, status);
  check_equal(status, status_word(1, 1, 0), "seed for the timeout meeting");
  held_write_begin(cell_reg(0, 2, 16'h20), (gen << 4) | 2);
  wrap_on_command[0] = 1'b1;
  held_write_release();
  expect_status(0, 2, status_word(2, 2, 1), "table-ready meeting a timeout");
  check(state_of(0, 2) == CELL_FREE, "entry free after the timeout meeting");
  check_equal(gen_of(0, 2), (gen + 1) % 16, "generation advanced once");

  // drop meets track to lost: entry free and the lost interrupt set
  write_ok(20'h00020, 32'hFFF);
  gen = gen_of(0, 4);
  seed_to_track(0, 4, 120, 0, 0);
  held_write_begin(cell_reg(0, 4, 16'h20), (gen << 4) | 3);
  fork
    held_write_release();
    begin
      while (!regs.regs_cells.acc_command_o) @(negedge clk);
      tb_track_valid = 1'b1;
      tb_track_carrier = 0;
      tb_track_entry = 4;
      tb_track_gen = gen;
      tb_track_lock = LOCK_LOST;
      @(negedge clk);
      tb_track_valid = 1'b0;
    end
  join
  expect_status(0, 4, status_word(1, 3, 0), "drop meeting track to lost accepted");
  check(state_of(0, 4) == CELL_FREE, "entry free after drop and lost");
  read_ok(20'h00028, data);
  check_equal(data[5], 1, "CELL_LOST set by the meeting");
  check_equal(data[6], 0, "no timeout");

  // two timeouts in one cycle are applied in successive cycles
  write_ok(20'h00020, 32'hFFF);
  seed_values(1, 5, 200, 0, 0, 0, 0, 10'h3FF);
  cell_command(1, 5, 1, gen_of(1, 5), status);
  seed_values(1, 6, 201, 0, 0, 0, 0, 10'h3FF);
  cell_command(1, 6, 1, gen_of(1, 6), status);
  write_ok(car_reg(1, 16'h028), 32'h0100_0042);
  tb_running[1]   = 1'b1;
  wrap_request[1] = 1'b1;
  cycles(6);
  check(state_of(1, 5) == CELL_FREE && state_of(1, 6) == CELL_FREE, "both timed out");
  read_ok(car_reg(1, 16'h14C), data);
  check_equal(data, 3, "PENDING_TIMEOUTS of carrier 1, the identity-100 seed too");
  read_ok(20'h00028, data);
  check_equal(data[6], 1, "PENDING_TIMEOUT interrupt");

  // soft reset: entries freed, generations advanced, commands rejected as stopped
  gen = gen_of(1, 2);
  write_ok(20'h00010, 32'h0201);
  check(state_of(1, 2) == CELL_FREE, "soft reset frees the carrier's entries");
  check_equal(gen_of(1, 2), (gen + 1) % 16, "soft reset advances the generation");
  cell_command(1, 2, 3, gen_of(1, 2), status);
  check_equal(status, status_word(2, 3, 4), "drop during soft reset");
  read_ok(car_reg(1, 16'h150), data);
  check_equal(data, 0, "counters held clear in soft reset");
  write_ok(20'h00010, 32'h0003);
  read_ok(car_reg(1, 16'h14C), data);
  check_equal(data, 0, "PENDING_TIMEOUTS cleared by the soft reset");
endtask

// test: a drop meets a pending timeout, the timeout first and the drop rejected on generation
task automatic test_drop_meet();
  logic [31:0] status;
  int gen;
  enable_carriers(2'b01);
  write_ok(car_reg(0, 16'h028), 32'h0100_0042);
  tb_running[0]   = 1'b1;
  wrap_request[0] = 1'b1;
  cycles(3);

  gen = gen_of(0, 2);
  seed_values(0, 2, 101, 0, 0, 0, 0, 10'h3FF);
  cell_command(0, 2, 1, gen, status);
  check_equal(status, status_word(1, 1, 0), "seed for the timeout meeting");
  held_write_begin(cell_reg(0, 2, 16'h20), (gen << 4) | 3);
  wrap_on_command[0] = 1'b1;
  held_write_release();
  expect_status(0, 2, status_word(2, 3, 1), "drop meeting a timeout");
  check(state_of(0, 2) == CELL_FREE, "entry free after the timeout meeting");
  check_equal(gen_of(0, 2), (gen + 1) % 16, "generation advanced once");
endtask

// test: pending timeout after the programmed number of frame wraps
task automatic test_pending_timeout();
  logic [31:0] status;
  logic [31:0] data;
  int gen;
  enable_carriers(2'b01);
  write_ok(car_reg(0, 16'h028), 32'h0300_0042);
  tb_running[0] = 1'b1;
  gen = gen_of(0, 3);
  seed_values(0, 3, 77, 0, 0, 0, 0, 10'h3FF);
  cell_command(0, 3, 1, gen, status);
  check_equal(status, status_word(1, 1, 0), "seed accepted");
  for (int wrap = 1; wrap <= 3; wrap++) begin
    wrap_request[0] = 1'b1;
    cycles(6);
    if (wrap < 3) check(state_of(0, 3) == CELL_PENDING, $sformatf("pending after %0d wraps", wrap));
  end
  check(state_of(0, 3) == CELL_FREE, "freed at the third wrap");
  check_equal(gen_of(0, 3), (gen + 1) % 16, "generation advanced");
  read_ok(car_reg(0, 16'h14C), data);
  check_equal(data, 1, "PENDING_TIMEOUTS");
  read_ok(20'h00028, data);
  check_equal(data[6], 1, "PENDING_TIMEOUT interrupt");
  check_equal(data[4], 0, "no CELL_PENDING interrupt for a seed");

  // table-ready in time keeps the entry
  gen = gen_of(0, 3);
  cell_command(0, 3, 1, gen, status);
  wrap_request[0] = 1'b1;
  cycles(6);
  wrap_request[0] = 1'b1;
  cycles(6);
  cell_command(0, 3, 2, gen, status);
  check_equal(status, status_word(1, 2, 0), "table-ready prior the timeout");
  repeat (4) begin
    wrap_request[0] = 1'b1;
    cycles(6);
  end
  check(state_of(0, 3) == CELL_TRACK, "tracked entry does not time out");
  check(load_valid == 1'b0, "load taken by the loops");
endtask

// confirmation responder: answers cp and sss windows like the estimators would
typedef struct {
  hoh_job_t job;
  longint   cycle;
  longint   index;
} job_log_t;
job_log_t jobs_seen[$];
hoh_loop_cmd_t loops_seen[$];
int cp_timing_offset;
bit cp_rule_extended;
int cp_errors[CP_HYPOTHESES];
bit cp_answer;
bit sss_answer;
logic [CONF_W-1:0] sss_confidence;
logic [GROUP_ID_W-1:0] sss_group;
bit sss_half;
bit sss_tdd;
bit sss_extended;
logic signed [IFO_W-1:0] sss_ifo;
logic signed [15:0] cp_residual;
// residual of each average less that of the rule's prefix
int cp_residual_deltas[CP_HYPOTHESES];

typedef struct packed {
  logic [CARRIER_W-1:0] carrier;
  logic [ENTRY_W-1:0] entry;
  logic [GEN_W-1:0] gen;
  logic [1:0] root;
  logic signed [IFO_W-1:0] ifo;
  logic [3:0] positions;
} sss_req_t;
sss_req_t sss_requests[$];

always @(posedge clk) begin
  if (rst_n && sss_req_valid && tb_sss_req_ready) begin
    sss_requests.push_back('{sss_req_carrier, sss_req_entry, sss_req_gen, sss_req_root,
                           sss_req_ifo, sss_req_positions});
  end
  if (rst_n && job_valid && tb_job_ready) begin
    job_log_t entry;
    entry.job   = job;
    entry.cycle = now;
    entry.index = tb_index[job.carrier];
    jobs_seen.push_back(entry);
  end
  if (rst_n && loop_valid && tb_loop_ready) loops_seen.push_back(loop_cmd);
end

// Automatic answers for the tests of several confirmations at once. The cp correlator answers
// a fixed delay after an average's last job with the planted timing of the cell's carrier, and the
// detector takes one request at a time and answers a fixed delay after that entry's pss windows.
bit auto_answer;
int auto_cp_delay;
int auto_sss_delay;
longint auto_pss[NUM_CARRIERS];
bit auto_pass[NUM_CELLS];
typedef struct {
  longint due;
  hoh_cp_result_t result;
} cp_due_t;
cp_due_t auto_cp_queue[$];
longint auto_cp_index[NUM_CELLS];
int auto_sss_cell;
longint auto_sss_due;

// the planted pss occurrence nearest to the one a cp average was placed for
function automatic longint auto_occurrence(input int carrier, input longint placed);
  longint half;
  longint distance;
  half = model_half_frame(tb_bw[carrier]);
  distance = signed48(placed - auto_pss[carrier]);
  distance = distance - ((distance % half) + half) % half;
  if (signed48(placed - auto_pss[carrier] - distance) > half / 2) distance += half;
  return wrap48(auto_pss[carrier] + distance);
endfunction

always @(posedge clk) begin
  if (rst_n && auto_answer && job_valid && tb_job_ready && job.job_type == JOB_CP &&
      32'(job.symbol) + 1 >= 32'(regs_shadow[job.carrier][SHADOW_CONFIRM_CFG][7:4])) begin
    cp_due_t answer;
    longint points;
    points = bw_fft_points(tb_bw[job.carrier]);
    answer.due = now + auto_cp_delay;
    answer.result = '0;
    answer.result.carrier = job.carrier;
    answer.result.entry = job.entry;
    answer.result.gen = job.gen;
    answer.result.valid = 1'b1;
    set_cp_timings(answer.result,
                   auto_occurrence(job.carrier, job.start_index + 5 * model_symbol(tb_bw[job.carrier]) +
                                   5 * points / 16), tb_bw[job.carrier], '{0, 0, 0});
    answer.result.residual = {CP_HYPOTHESES{16'sd1200}};
    auto_cp_queue.push_back(answer);
  end
  if (rst_n && auto_answer && sss_req_valid && tb_sss_req_ready) begin
    tb_sss_req_ready <= 1'b0;
    auto_sss_cell <= 8 * sss_req_carrier + sss_req_entry;
    auto_sss_due <= -1;
  end
  if (rst_n && auto_answer && job_valid && tb_job_ready && job.job_type == JOB_PSS && job.antenna &&
      8 * job.carrier + job.entry == auto_sss_cell) begin
    auto_sss_due <= now + auto_sss_delay;
  end
end

always @(negedge clk) begin
  if (auto_answer) begin
    tb_cp_valid = 1'b0;
    tb_sss_valid = 1'b0;
    if (auto_cp_queue.size() > 0 && auto_cp_queue[0].due <= now) begin
      cp_due_t answer;
      answer = auto_cp_queue.pop_front();
      tb_cp_valid = 1'b1;
      tb_cp = answer.result;
      auto_cp_index[8*answer.result.carrier+answer.result.entry] = tb_index[answer.result.carrier];
    end
    if (auto_sss_due >= 0 && auto_sss_due <= now) begin
      tb_sss_valid = 1'b1;
      tb_sss = '0;
      tb_sss.carrier = auto_sss_cell / 8;
      tb_sss.entry = auto_sss_cell % 8;
      tb_sss.gen = gen_of(auto_sss_cell / 8, auto_sss_cell % 8);
      tb_sss.valid = 1'b1;
      tb_sss.group = 20 + auto_sss_cell;
      tb_sss.confidence = auto_pass[auto_sss_cell] ?
          regs_shadow[auto_sss_cell/8][SHADOW_SSS_THRESHOLD][15:0] : '0;
      auto_sss_due = -1;
      tb_sss_req_ready = 1'b1;
    end
  end
end

// test: both carriers confirm at once at 1.4 MHz, each with a cell and a peak 10 samples earlier
// at another frequency hypothesis that the detector rejects, carrier 1's pss 685 samples ahead of
// carrier 0's. Each carrier's cell takes a cp context on the first occurrence, and the detector
// serves one entry from its earliest captured window to its result, so every cell is detected on
// the first pss occurrence after its cp result.
task automatic test_confirm_carriers();
  int first;
  longint list_index[NUM_CARRIERS];
  longint limit;
  enable_carriers(2'b11);
  for (int carrier = 0; carrier < 2; carrier++) begin
    tb_bw[carrier] = BW_1M4;
    tb_run[carrier] = 1'b1;
    tb_auto_wrap[carrier] = 1'b1;
  end
  index_load[0] = 48'h48_BB2E_48C8;
  index_load[1] = 48'hAE_DB20_B6FD;
  auto_answer = 1'b1;
  auto_cp_delay = 650;
  auto_sss_delay = 3800;
  auto_sss_due = -1;
  auto_sss_cell = -1;
  auto_pass = '{default: 1'b0};
  auto_pass[0] = 1'b1;
  auto_pass[8] = 1'b1;
  cycles(4);
  first = jobs_seen.size();
  for (int carrier = 0; carrier < 2; carrier++) begin
    list_index[carrier] = tb_index[carrier];
    auto_pss[carrier] = wrap48(tb_index[carrier] + 8 * model_symbol(BW_1M4) + 5 * 128 / 16 + 2000 -
                               685 * carrier);
    send_peaks(carrier, '{make_peak(1, auto_pss[carrier], -2 - carrier),
                          make_peak(1, wrap48(auto_pss[carrier] - 10), 2)});
  end

  limit = now + 4 * 1_689_600;
  while (!(state_of(0, 0) == CELL_PENDING && state_of(1, 0) == CELL_PENDING &&
           state_of(0, 1) == CELL_FREE && state_of(1, 1) == CELL_FREE) && now < limit) begin
    @(negedge clk);
  end
  cycles(20);
  for (int carrier = 0; carrier < 2; carrier++) begin
    longint pss_job;
    longint first_cp;
    logic [31:0] data;
    check(state_of(carrier, 0) == CELL_PENDING,
          $sformatf("carrier %0d: the cell's entry pending", carrier));

    // the cell's cp windows on the first occurrence of the list, the other peak's on the next
    first_cp = -1;
    for (int index = first; index < jobs_seen.size(); index++) begin
      if (jobs_seen[index].job.carrier == carrier && jobs_seen[index].job.entry == 0 &&
          jobs_seen[index].job.job_type == JOB_CP && first_cp < 0) begin
        first_cp = jobs_seen[index].job.start_index;
      end
    end
    check(first_cp >= 0 && signed48(first_cp - list_index[carrier]) < 2100,
          $sformatf("carrier %0d: cell's cp windows on the first occurrence", carrier));
    check(state_of(carrier, 1) == CELL_FREE,
          $sformatf("carrier %0d: the rejected peak's entry free", carrier));

    // the detection is made on the first occurrence whose windows lie ahead of the cp result
    pss_job = -1;
    for (int index = first; index < jobs_seen.size(); index++) begin
      if (jobs_seen[index].job.carrier == carrier && jobs_seen[index].job.entry == 0 &&
          jobs_seen[index].job.job_type == JOB_PSS) begin
        pss_job = jobs_seen[index].job.start_index;
      end
    end
    check(pss_job >= 0, $sformatf("carrier %0d: pss window of the cell", carrier));
    check(signed48(pss_job - model_sss_before(BW_1M4, 0) - auto_cp_index[8*carrier]) > 64 &&
          signed48(pss_job - model_sss_before(BW_1M4, 0) - auto_cp_index[8*carrier]) <=
          64 + model_half_frame(BW_1M4),
          $sformatf("carrier %0d: sss windows on the first occurrence after the cp result", carrier));
    read_ok(cell_reg(carrier, 0, 16'h00), data);
    read_ok(cell_reg(carrier, 0, 16'h04), data);
    check_equal(data, wrap48(pss_job - model_pss_in_frame(BW_1M4, 1'b0, 1'b0)) & 32'hFFFF_FFFF,
                $sformatf("carrier %0d: confirmed frame start", carrier));
  end
  auto_answer = 1'b0;
endtask

// The cp result's timing of every average, from the pss estimate q of the prefix the rule chose:
// each other average's estimate lies errors[h] samples after q. An estimate is the average's timing
// plus five symbols of its prefix, and for a TDD cell with normal prefix one step more.
function automatic longint model_pss_tail(input hoh_bw_e bw, input int hypothesis);
  longint points;
  points = bw_fft_points(bw);
  case (hypothesis)
    CP_EXTENDED: return 5 * (points + points / 4);
    CP_NORMAL_FDD: return 5 * (points + points * 9 / 128);
    default: return 5 * (points + points * 9 / 128) + points / 128;
  endcase
endfunction

function automatic void set_cp_timings(inout hoh_cp_result_t result, input longint estimate,
                                       input hoh_bw_e bw, input int errors[CP_HYPOTHESES]);
  for (int hypothesis = 0; hypothesis < CP_HYPOTHESES; hypothesis++) begin
    result.timing[hypothesis] = wrap48(estimate + errors[hypothesis] -
                                       model_pss_tail(bw, hypothesis));
  end
  // the rule's normal average places the windows, with no tdd step in its estimate
  if (!result.extended_cp) begin
    result.timing[CP_NORMAL_TDD] = wrap48(estimate - model_pss_tail(bw, CP_NORMAL_FDD));
  end
endfunction

// test: both carriers at 20 MHz, carrier 1's pss 0.1 ms after carrier 0's. Carrier 0's cell A
// takes the detector on its first fd occurrence, and carrier 1's cell C, refused until its windows
// are nearly overwritten, moves one occurrence and is owed the detector. On that occurrence
// carrier 0's second cell B, whose windows come first, is held off, C is detected, and B follows
// on the next occurrence.
task automatic test_confirm_owed();
  int first;
  longint limit;
  longint half;
  longint pss_a;
  longint pss_b;
  longint pss_c;
  enable_carriers(2'b11);
  for (int carrier = 0; carrier < 2; carrier++) begin
    tb_bw[carrier] = BW_20M;
    tb_run[carrier] = 1'b1;
    tb_auto_wrap[carrier] = 1'b1;
  end
  index_load[0] = 48'h0012_0000_0000;
  index_load[1] = 48'h0345_0000_0000;
  auto_answer = 1'b1;
  auto_cp_delay = 650;
  auto_sss_delay = 3800;
  auto_sss_due = -1;
  auto_sss_cell = -1;
  auto_pass = '{default: 1'b1};
  half = model_half_frame(BW_20M);
  cycles(4);
  first = jobs_seen.size();
  for (int carrier = 0; carrier < 2; carrier++) begin
    auto_pss[carrier] = wrap48(tb_index[carrier] + 8 * model_symbol(BW_20M) + 5 * 2048 / 16 + 2000 +
                               3072 * carrier);
    send_peaks(carrier, '{make_peak(1, auto_pss[carrier], 0)});
  end

  // B's list once A's average has ended, on the same pss position
  limit = now + 1_000_000;
  while (auto_cp_index[0] == 0 && now < limit) @(negedge clk);
  send_peaks(0, '{make_peak(2, wrap48(auto_pss[0] + half), 0)});

  limit = now + 5 * 1_689_600;
  while (!(state_of(0, 0) == CELL_PENDING && state_of(0, 1) == CELL_PENDING &&
           state_of(1, 0) == CELL_PENDING) && now < limit) begin
    @(negedge clk);
  end
  check(state_of(0, 0) == CELL_PENDING && state_of(0, 1) == CELL_PENDING &&
        state_of(1, 0) == CELL_PENDING, "cells A, B and C pending");

  pss_a = -1;
  pss_b = -1;
  pss_c = -1;
  for (int index = first; index < jobs_seen.size(); index++) begin
    hoh_job_t seen;
    seen = jobs_seen[index].job;
    if (seen.job_type == JOB_PSS) begin
      if (seen.carrier == 0 && seen.entry == 0) pss_a = seen.start_index;
      if (seen.carrier == 0 && seen.entry == 1) pss_b = seen.start_index;
      if (seen.carrier == 1 && seen.entry == 0) pss_c = seen.start_index;
    end
  end
  check(pss_a >= 0 && pss_b >= 0 && pss_c >= 0, "pss windows of A, B and C");
  check_equal(signed48(pss_c - pss_a - (auto_pss[1] - auto_pss[0])), half,
              "C detected one occurrence after A");
  check_equal(signed48(pss_b - pss_a), 2 * half, "B held off while C is owed, detected next");
  auto_answer = 1'b0;
endtask

// test: CP_SYMBOLS changes at a frame wrap inside an average. The average keeps the K of its
// plan in every job, and the next plan takes the new K.
task automatic test_cp_symbols();
  int first;
  int count;
  enable_carriers(2'b01);
  tb_bw[0] = BW_1M4;
  tb_run[0] = 1'b1;
  index_load[0] = 48'h0000_2000_0000;
  cycles(4);
  first = jobs_seen.size();
  send_peaks(0, '{make_peak(1, near_peak(BW_1M4), 0)});
  while (jobs_seen.size() < first + 1) @(negedge clk);
  write_ok(car_reg(0, 16'h028), 32'h1400_0042);
  wrap_request[0] = 1'b1;
  cycles(40);
  check_equal(regs_shadow[0][SHADOW_CONFIRM_CFG][7:4], 4, "new CP_SYMBOLS active");
  cycles(200_000);
  count = 0;
  for (int index = first; index < jobs_seen.size(); index++) begin
    if (jobs_seen[index].job.job_type == JOB_CP && jobs_seen[index].job.entry == 0) begin
      check_equal(jobs_seen[index].job.symbol, count, "job number within the average");
      check_equal(jobs_seen[index].job.slot, 8, "K of the plan in the job");
      count++;
    end
  end
  check_equal(count, 8, "cp jobs of the average planned with eight symbols");

  // a later plan takes four
  first = jobs_seen.size();
  send_peaks(0, '{make_peak(2, near_peak(BW_1M4), 0)});
  cycles(800_000);
  count = 0;
  for (int index = first; index < jobs_seen.size(); index++) begin
    if (jobs_seen[index].job.job_type == JOB_CP && jobs_seen[index].job.entry == 1) begin
      check_equal(jobs_seen[index].job.slot, 4, "K of the later plan in the job");
      count++;
    end
  end
  check_equal(count, 4, "cp jobs of the average planned with four symbols");
endtask

// peaks of one search cycle on a carrier
task automatic send_peaks(input int carrier, input hoh_peak_t peaks[$]);
  @(negedge clk);
  tb_peaks[carrier] = '0;
  foreach (peaks[index]) tb_peaks[carrier][index] = peaks[index];
  tb_peak_count[carrier]  = peaks.size();
  tb_peaks_valid[carrier] = 1'b1;
  @(negedge clk);
  tb_peaks_valid[carrier] = 1'b0;
endtask

function automatic hoh_peak_t make_peak(input int root, input longint index, input int hypothesis);
  hoh_peak_t peak;
  peak = '0;
  peak.root = root;
  peak.index = index;
  peak.hypothesis = hypothesis;
  peak.metric = 24'h20000;
  return peak;
endfunction

// model of the confirmation windows, from the architecture and interface manuals
function automatic longint model_half_frame(hoh_bw_e bw);
  return 75 * bw_fft_points(bw);
endfunction

function automatic longint model_symbol(hoh_bw_e bw);
  return bw_fft_points(bw) + bw_fft_points(bw) * 9 / 128;
endfunction

function automatic longint model_sss_before(hoh_bw_e bw, int position);
  longint points;
  points = bw_fft_points(bw);
  case (position)
    0: return 3 * (points + points / 4);
    1:
    return points + (points + points * 10 / 128) + (points + points * 9 / 128) + points * 9 / 128;
    2: return points + points / 4;
    default: return points + points * 9 / 128;
  endcase
endfunction

function automatic longint model_pss_in_frame(hoh_bw_e bw, bit tdd, bit extended_cp);
  longint points;
  longint slot;
  points = bw_fft_points(bw);
  slot   = points * 15 / 2;
  if (!tdd && !extended_cp)
    return points * 10 / 128 + points + 5 * (points * 9 / 128 + points) + points * 9 / 128;
  if (!tdd) return 5 * (points / 4 + points) + points / 4;
  if (!extended_cp)
    return 2 * slot + points * 10 / 128 + points + points * 9 / 128 + points + points * 9 / 128;
  return 2 * slot + 2 * (points / 4 + points) + points / 4;
endfunction

// rotator word of a frequency in 1/65,536 subcarrier: exact 2^16 / N, or 43,691 / 1,024 at
// 1536 points as the control manual gives it
function automatic longint word_of(input longint freq, input hoh_bw_e bw);
  if (bw == BW_15M) return ((freq * 43691) >>> 10) & 32'hFFFF_FFFF;
  return (freq * 65536 / bw_fft_points(bw)) & 32'hFFFF_FFFF;
endfunction

function automatic longint wrap48(input longint value);
  return value & 48'hFFFF_FFFF_FFFF;
endfunction

function automatic longint signed48(input longint value);
  longint masked;
  masked = wrap48(value);
  return masked[47] ? masked - (longint'(1) << 48) : masked;
endfunction

// a confirmation word removes the offset it names: round(-f 2^32 / N) as in the reference model,
// within 8 ppm at 1536 points
function automatic bit removes_offset(input longint word, input real subcarriers, input hoh_bw_e bw);
  real exact;
  longint expected;
  longint difference;
  longint limit;
  exact = -subcarriers / real'(bw_fft_points(bw)) * 4294967296.0;
  expected = longint'(exact) & 32'hFFFF_FFFF;
  difference = (word - expected) & 32'hFFFF_FFFF;
  if (difference >= 64'h8000_0000) difference = 64'h1_0000_0000 - difference;
  limit = 0;
  if (bw == BW_15M) limit = longint'(exact < 0 ? -exact : exact) / 125000 + 1;
  return difference <= limit;
endfunction

// capture samples a confirmation job reads from its start: N, or 5N/2 for a cp job
function automatic longint window_span(input hoh_job_t job);
  longint points;
  points = bw_fft_points(tb_bw[job.carrier]);
  return (job.job_type == JOB_CP) ? points * 5 / 2 : points;
endfunction

// a confirmation job is offered only once its whole window is captured
task automatic check_captured(input int first, input int count);
  for (int job_index = first; job_index < first + count; job_index++) begin
    check(signed48(jobs_seen[job_index].index - jobs_seen[job_index].job.start_index -
                   window_span(jobs_seen[job_index].job)) >= 0,
          $sformatf("job %0d offered with its window captured", job_index - first));
  end
endtask

// peak index whose first cp window lies 2,000 samples ahead of the index
function automatic longint near_peak(input hoh_bw_e bw);
  int symbols;
  symbols = regs_shadow[0][SHADOW_CONFIRM_CFG][7:4];
  return wrap48(tb_index[0] + (4 + symbols) * model_symbol(bw) + 5 * bw_fft_points(bw) / 16 + 2000);
endfunction

// word the loops are loaded with, which removes the fractional part left by the integer split
function automatic longint load_word_of(input longint freq, input hoh_bw_e bw);
  longint ifo;
  ifo = (freq + 32768) >>> 16;
  return word_of((ifo <<< 16) - freq, bw);
endfunction

// runs one confirmation of a peak on carrier 0 and checks every window
task automatic confirm_one(input int root, input longint peak_index, input int hypothesis,
                           input bit pass, input int expect_entry);
  hoh_bw_e bw;
  longint points;
  longint half;
  longint spacing;
  int symbols;
  int first_job;
  int first_loop;
  longint first_cp;
  longint timing;
  longint reference;
  hoh_cp_result_t sent;
  longint pss;
  int total;
  int ifo;
  int ffo;
  int gen;
  longint list_index;
  longint cp_index;
  bw = tb_bw[0];
  points = bw_fft_points(bw);
  half = model_half_frame(bw);
  spacing = model_symbol(bw);
  symbols = regs_shadow[0][SHADOW_CONFIRM_CFG][7:4];
  first_job = jobs_seen.size();
  first_loop = loops_seen.size();
  list_index = tb_index[0];
  send_peaks(0, '{make_peak(root, peak_index, hypothesis)});
  while (jobs_seen.size() < first_job + symbols) @(negedge clk);
  gen = gen_of(0, expect_entry);
  check(state_of(0, expect_entry) == CELL_CONFIRM, "entry in confirm");

  // cp windows: one symbol apart, prior the earliest sss of the chosen occurrence
  first_cp = jobs_seen[first_job].job.start_index;
  check(
      ((first_cp + (4 + symbols) * spacing + 5 * points / 16 - peak_index) % half + half) % half == 0,
      "first cp window on a pss occurrence of the peak");
  check(signed48(first_cp - list_index) > 0, "first cp window ahead of the index");
  check(signed48(first_cp - half - list_index) < 64 + 8 * points,
        "cp windows on the first occurrence with room");
  check_captured(first_job, symbols);
  for (int job_index = 0; job_index < symbols; job_index++) begin
    hoh_job_t cp;
    cp = jobs_seen[first_job+job_index].job;
    check(cp.job_type == JOB_CP && cp.carrier == 0 && cp.entry == expect_entry && cp.gen == gen,
          "cp job fields");
    check_equal(cp.start_index, wrap48(first_cp + job_index * spacing), "cp window start");
  end
  check(loops_seen.size() >= first_loop + 1, "rotator set prior the cp windows");
  check(removes_offset(loops_seen[first_loop].freq_word, real'(hypothesis) / 2.0, bw),
        $sformatf("rotator word 0x%08x removes the hypothesis frequency %0d/2",
                  loops_seen[first_loop].freq_word, hypothesis));
  check_equal(loops_seen[first_loop].effective_index, first_cp,
              "rotator set from the first cp window");

  // cp result: pss estimate five symbols after the symbol of the last cp window
  reference = first_cp + (symbols + 4) * spacing + 5 * points / 16 + cp_timing_offset;
  @(negedge clk);
  cp_index = tb_index[0];
  tb_cp_valid = 1'b1;
  tb_cp = '0;
  tb_cp.carrier = 0;
  tb_cp.entry = expect_entry;
  tb_cp.gen = gen;
  tb_cp.valid = 1'b1;
  tb_cp.extended_cp = cp_rule_extended;
  set_cp_timings(tb_cp, reference, bw, cp_errors);
  for (int average = 0; average < CP_HYPOTHESES; average++) begin
    tb_cp.residual[average] = cp_residual + cp_residual_deltas[average];
  end
  tb_cp.residual[cp_rule_extended ? CP_EXTENDED : CP_NORMAL_TDD] = cp_residual;
  sent = tb_cp;
  @(negedge clk);
  tb_cp_valid = 1'b0;
  total = hypothesis * 32768 + cp_residual;
  ifo = (total + 32768) >>> 16;
  ffo = total - ifo * 65536;

  // sss and pss windows on a later occurrence
  begin
    int positions[$];
    int hint_duplex;
    int hint_prefix;
    int fd_jobs;
    hint_duplex = regs_shadow[0][SHADOW_CONFIRM_CFG][17:16];
    hint_prefix = regs_shadow[0][SHADOW_CONFIRM_CFG][21:20];
    for (int position = 0; position < 4; position++) begin
      bit tdd;
      bit extended;
      tdd = position < 2;
      extended = position == 0 || position == 2;
      if ((hint_duplex == 1 && tdd) || (hint_duplex == 2 && !tdd) ||
            (hint_prefix == 1 && extended) || (hint_prefix == 2 && !extended))
        continue;
      positions.push_back(position);
    end
    fd_jobs = 2 * positions.size() + 2;
    while (jobs_seen.size() < first_job + symbols + fd_jobs) @(negedge clk);
    begin
      logic [3:0] mask;
      mask = '0;
      foreach (positions[index]) mask[3-positions[index]] = 1'b1;
      check(sss_requests.size() > 0, "detection requested");
      check(
          sss_requests[$].entry == expect_entry && sss_requests[$].gen == gen &&
              sss_requests[$].root == root && sss_requests[$].ifo == ifo &&
              sss_requests[$].positions == mask,
          "detection request fields");
    end
    pss = jobs_seen[first_job+symbols+fd_jobs-1].job.start_index;
    check(((pss - reference) % half + half) % half == 0,
          "pss window on an occurrence of the cp timing");
    check(signed48(pss - reference) >= half, "pss window on a later occurrence");
    check(signed48(pss - model_sss_before(bw, 0) - cp_index) > 0,
          "earliest sss window ahead of the index");
    check_captured(first_job + symbols, fd_jobs);
    foreach (positions[index]) begin
      for (int antenna = 0; antenna < 2; antenna++) begin
        hoh_job_t sss;
        sss = jobs_seen[first_job+symbols+2*index+antenna].job;
        check(sss.job_type == JOB_SSS && sss.antenna == antenna && sss.ifo == ifo && sss.gen == gen,
              "sss job fields");
        check_equal(sss.start_index, wrap48(pss - model_sss_before(bw, positions[index])),
                    "sss window start");
      end
    end
    check(
        jobs_seen[first_job+symbols+fd_jobs-2].job.job_type == JOB_PSS &&
            jobs_seen[first_job+symbols+fd_jobs-1].job.antenna == 1,
        "pss windows on both antennas");
    check(removes_offset(loops_seen[first_loop+1].freq_word, real'(ffo) / 65536.0, bw),
          $sformatf("rotator word 0x%08x removes the fractional offset %0d/65536",
                    loops_seen[first_loop+1].freq_word, ffo));
  end

  // detection
  @(negedge clk);
  tb_sss_valid = 1'b1;
  tb_sss = '0;
  tb_sss.carrier = 0;
  tb_sss.entry = expect_entry;
  tb_sss.gen = gen;
  tb_sss.valid = 1'b1;
  tb_sss.group = sss_group;
  tb_sss.half_frame = sss_half;
  tb_sss.tdd = sss_tdd;
  tb_sss.extended_cp = sss_extended;
  tb_sss.ifo = sss_ifo;
  tb_sss.confidence = pass ? regs_shadow[0][SHADOW_SSS_THRESHOLD][15:0] : 
        regs_shadow[0][SHADOW_SSS_THRESHOLD][15:0] - 1;
  @(negedge clk);
  tb_sss_valid = 1'b0;
  cycles(12);
  if (pass) begin
    logic [31:0] data;
    check(state_of(0, expect_entry) == CELL_PENDING, "confirmed entry pending");
    read_ok(cell_reg(0, expect_entry, 16'h00), data);
    check_equal(data[16:8], 3 * sss_group + root, "confirmed identity");
    check_equal(data[18], sss_tdd, "confirmed duplex");
    check_equal(data[17], sss_extended, "confirmed prefix");
    read_ok(cell_reg(0, expect_entry, 16'h04), data);
    // the detector's prefix and duplex choose the cp average the frame start comes from
    begin
      int found;
      found = sss_extended ? CP_EXTENDED : sss_tdd ? CP_NORMAL_TDD : CP_NORMAL_FDD;
      check_equal(data, wrap48(
                  pss + signed48(sent.timing[found] + model_pss_tail(bw, found) - reference) -
                  model_pss_in_frame(bw, sss_tdd, sss_extended) - (sss_half ? half : 0)
                  ) & 32'hFFFF_FFFF, "confirmed frame start");
    end
    read_ok(cell_reg(0, expect_entry, 16'h0C), data);
    // the fractional offset of the same average, modulo one subcarrier from the rule's
    begin
      int found;
      longint turn;
      found = sss_extended ? CP_EXTENDED : sss_tdd ? CP_NORMAL_TDD : CP_NORMAL_FDD;
      turn = longint'($signed(sent.residual[found] - sent.residual[cp_rule_extended ? CP_EXTENDED :
                                                                   CP_NORMAL_TDD]));
      check_equal(data, (int'(sss_ifo) * 65536 + ffo + turn) & 32'hFFFF_FFFF,
                  "confirmed frequency");
    end
  end else begin
    check(state_of(0, expect_entry) == CELL_FREE, "rejected entry free");
    check_equal(gen_of(0, expect_entry), (gen + 1) % 16, "rejected entry generation");
  end
endtask

// test: one confirmation passing and one failing, windows checked
task automatic test_confirm_flow();
  logic [31:0] data;
  enable_carriers(2'b01);
  tb_bw[0] = BW_20M;
  tb_run[0] = 1'b1;
  index_load[0] = 48'h0000_1234_0000;
  cycles(4);
  sss_group = 61;
  sss_half = 1'b1;
  sss_tdd = 1'b1;
  sss_extended = 1'b0;
  sss_ifo = 2;
  cp_residual = -16'sd1200;
  cp_timing_offset = 3;
  cp_rule_extended = 1'b0;
  cp_errors = '{0, 7, -9};
  cp_residual_deltas = '{0, 300, -500};
  confirm_one(1, near_peak(BW_20M), -3, 1'b1, 0);
  read_ok(20'h00028, data);
  check_equal(data[4], 1, "CELL_PENDING interrupt");
  read_ok(car_reg(0, 16'h144), data);
  check_equal(data, 1, "CONFIRM_STARTS");

  // fdd-only hint, 15 MHz, a failing confirmation
  write_ok(car_reg(0, 16'h028), 32'h1401_0062);
  tb_bw[0] = BW_15M;
  sss_tdd = 1'b0;
  cp_residual = 16'sd20000;
  confirm_one(2, near_peak(BW_15M), 4, 1'b0, 1);
  read_ok(car_reg(0, 16'h148), data);
  check_equal(data, 1, "CONFIRM_REJECTS");

  // 10 MHz, a negative fractional offset in the words and the reported frequency
  tb_bw[0] = BW_10M;
  sss_group = 20;
  sss_half = 1'b0;
  sss_ifo = -1;
  cp_residual = 16'sd1200;
  cp_errors = '{0, -5, 11};
  cp_residual_deltas = '{0, -700, 250};
  confirm_one(0, near_peak(BW_10M), -3, 1'b1, 1);

  // The frame start follows the detector's prefix and duplex, also against the rule's prefix:
  // extended rule with an FDD normal cell, normal rule with an FDD extended cell, and extended
  // rule with a TDD normal cell.
  cp_rule_extended = 1'b1;
  cp_errors = '{3, -6, 0};
  confirm_one(2, near_peak(BW_10M), 1, 1'b1, 2);
  cp_rule_extended = 1'b0;
  sss_extended = 1'b1;
  cp_errors = '{0, 4, 12};
  confirm_one(1, near_peak(BW_10M), 0, 1'b1, 3);
  cp_rule_extended = 1'b1;
  sss_group = 30;
  sss_tdd = 1'b1;
  sss_extended = 1'b0;
  cp_errors = '{-4, 2, 0};
  confirm_one(2, near_peak(BW_10M), 2, 1'b1, 4);
endtask

// the detector takes one request and refuses others until its result
bit detector_single;
always @(posedge clk) begin
  if (rst_n && detector_single && sss_req_valid && tb_sss_req_ready) tb_sss_req_ready <= 1'b0;
end

function automatic int jobs_of(input int first, input int entry, input hoh_job_type_e job_type);
  int count;
  count = 0;
  for (int index = first; index < jobs_seen.size(); index++) begin
    if (jobs_seen[index].job.entry == entry &&
        (jobs_seen[index].job.job_type == job_type ||
         (job_type == JOB_SSS && jobs_seen[index].job.job_type == JOB_PSS))) begin
      count++;
    end
  end
  return count;
endfunction

task automatic send_sss(input int entry, input int group, input bit pass);
  @(negedge clk);
  tb_sss_valid = 1'b1;
  tb_sss = '0;
  tb_sss.carrier = 0;
  tb_sss.entry = entry;
  tb_sss.gen = gen_of(0, entry);
  tb_sss.valid = 1'b1;
  tb_sss.group = group;
  tb_sss.confidence = pass ? regs_shadow[0][SHADOW_SSS_THRESHOLD][15:0] : '0;
  @(negedge clk);
  tb_sss_valid = 1'b0;
endtask

// test: two confirmations of one list, with a detector that serves one request at a time,
// both offer all their windows and reach PENDING
task automatic test_confirm_pair();
  int first;
  int served;
  int other;
  longint peak;
  longint limit;
  enable_carriers(2'b01);
  tb_bw[0] = BW_5M;
  tb_run[0] = 1'b1;
  index_load[0] = 48'h0000_0300_0000;
  cycles(4);
  detector_single = 1'b1;
  first = jobs_seen.size();
  peak = near_peak(BW_5M);
  send_peaks(0, '{make_peak(0, peak, 0), make_peak(1, wrap48(peak + 40), 0)});

  // cp windows of both, then their results
  while (jobs_of(first, 0, JOB_CP) < regs_shadow[0][SHADOW_CONFIRM_CFG][7:4] ||
         jobs_of(first, 1, JOB_CP) < regs_shadow[0][SHADOW_CONFIRM_CFG][7:4]) begin
    @(negedge clk);
  end
  for (int entry = 0; entry < 2; entry++) begin
    longint last_cp;
    last_cp = 0;
    foreach (jobs_seen[index]) begin
      if (index >= first && jobs_seen[index].job.entry == entry &&
          jobs_seen[index].job.job_type == JOB_CP) begin
        last_cp = jobs_seen[index].job.start_index;
      end
    end
    @(negedge clk);
    tb_cp_valid = 1'b1;
    tb_cp = '0;
    tb_cp.carrier = 0;
    tb_cp.entry = entry;
    tb_cp.gen = gen_of(0, entry);
    tb_cp.valid = 1'b1;
    set_cp_timings(tb_cp, last_cp + 5 * 512 / 16 + 5 * model_symbol(BW_5M), BW_5M, '{4, 0, 0});
    tb_cp.residual = {CP_HYPOTHESES{16'sd300}};
    @(negedge clk);
    tb_cp_valid = 1'b0;
  end

  // the detector serves one entry, whose fd windows must all be offered
  while (sss_requests.size() == 0) @(negedge clk);
  served = sss_requests[0].entry;
  other = 1 - served;
  limit = now + 3_000_000;
  while (jobs_of(first, served, JOB_SSS) < 10 && now < limit) @(negedge clk);
  check_equal(jobs_of(first, served, JOB_SSS), 10, "fd windows of the entry being detected");
  check_equal(jobs_of(first, other, JOB_SSS), 0, "no fd window before the detector takes the request");
  check_equal(sss_requests.size(), 1, "one request taken at a time");
  send_sss(served, 12, 1'b1);
  tb_sss_req_ready = 1'b1;

  // then the other entry, on the same occurrence
  limit = now + 100_000;
  while (jobs_of(first, other, JOB_SSS) < 10 && now < limit) @(negedge clk);
  check_equal(jobs_of(first, other, JOB_SSS), 10, "fd windows of the second entry");
  send_sss(other, 13, 1'b1);
  cycles(12);
  check(state_of(0, 0) == CELL_PENDING && state_of(0, 1) == CELL_PENDING, "both entries pending");
  detector_single = 1'b0;
endtask

// cells of either carrier with cp jobs queued since job number first
function automatic int cp_cells(input int first);
  bit seen[int];
  for (int index = first; index < jobs_seen.size(); index++) begin
    if (jobs_seen[index].job.job_type == JOB_CP) begin
      seen[8 * jobs_seen[index].job.carrier + jobs_seen[index].job.entry] = 1'b1;
    end
  end
  return seen.size();
endfunction

function automatic int confirming();
  int count;
  count = 0;
  for (int carrier = 0; carrier < 2; carrier++) begin
    for (int entry = 0; entry < 8; entry++) count += state_of(carrier, entry) == CELL_CONFIRM;
  end
  return count;
endfunction

// test: four confirmations on two carriers whose results never come. At most two cp averages run
// at once, a cp result without a usable average rejects its entry, and every confirmation still
// open ends in FREE at the fourth frame wrap of its carrier.
task automatic test_confirm_expiry();
  int first;
  int gens[2][2];
  longint limit;
  logic [31:0] data;
  enable_carriers(2'b11);
  for (int carrier = 0; carrier < 2; carrier++) begin
    tb_bw[carrier] = BW_1M4;
    tb_run[carrier] = 1'b1;
  end
  index_load[0] = 48'h0000_4000_0000;
  index_load[1] = 48'h0000_7000_0100;
  cycles(4);
  first = jobs_seen.size();
  for (int carrier = 0; carrier < 2; carrier++) begin
    longint peak;
    peak = wrap48(tb_index[carrier] +
                  (4 + regs_shadow[carrier][SHADOW_CONFIRM_CFG][7:4]) * model_symbol(BW_1M4) +
                  5 * 128 / 16 + 2000);
    send_peaks(carrier, '{make_peak(0, peak, 0), make_peak(1, wrap48(peak + 40), 2)});
  end
  cycles(2000);
  check_equal(confirming(), 4, "two confirmations started on each carrier");
  for (int carrier = 0; carrier < 2; carrier++) begin
    for (int entry = 0; entry < 2; entry++) gens[carrier][entry] = gen_of(carrier, entry);
  end

  // every window of the first occurrence is captured, and only two entries placed cp jobs
  limit = now + 900_000;
  while (now < limit) @(negedge clk);
  check_equal(cp_cells(first), 2, "cells with cp jobs while no average has ended");
  check_equal(jobs_seen.size() - first, 2 * regs_shadow[0][SHADOW_CONFIRM_CFG][7:4],
              "cp jobs of two averages");

  // an average without a usable symbol rejects its entry and frees a place for another
  @(negedge clk);
  tb_cp_valid = 1'b1;
  tb_cp = '0;
  tb_cp.carrier = jobs_seen[first].job.carrier;
  tb_cp.entry = jobs_seen[first].job.entry;
  tb_cp.gen = jobs_seen[first].job.gen;
  tb_cp.valid = 1'b0;
  @(negedge clk);
  tb_cp_valid = 1'b0;
  cycles(20);
  check(state_of(jobs_seen[first].job.carrier, jobs_seen[first].job.entry) == CELL_FREE,
        "entry of an unusable cp result rejected");
  limit = now + 2_500_000;
  while (cp_cells(first) < 3 && now < limit) @(negedge clk);
  check_equal(cp_cells(first), 3, "a third entry places its cp jobs");

  // the three left expire at the fourth frame wrap, whatever phase they are in
  for (int wrap = 1; wrap <= 4; wrap++) begin
    wrap_request[0] = 1'b1;
    wrap_request[1] = 1'b1;
    cycles(40);
    if (wrap < 4) check_equal(confirming(), 3, $sformatf("confirming after %0d frame wraps", wrap));
  end
  check_equal(confirming(), 0, "no confirmation left after the fourth frame wrap");
  for (int carrier = 0; carrier < 2; carrier++) begin
    for (int entry = 0; entry < 2; entry++) begin
      check(state_of(carrier, entry) == CELL_FREE && gen_of(carrier, entry) != gens[carrier][entry],
            $sformatf("carrier %0d entry %0d rejected", carrier, entry));
    end
  end
  read_ok(car_reg(0, 16'h148), data);
  begin
    logic [31:0] other;
    read_ok(car_reg(1, 16'h148), other);
    check_equal(data + other, 4, "CONFIRM_REJECTS of both carriers");
  end
endtask

// test: peaks match every entry in use, also one pending past the next search cycle
task automatic test_dr6_pending_match();
  logic [31:0] data;
  longint base;
  longint half;
  int starts;
  enable_carriers(2'b01);
  tb_bw[0] = BW_5M;
  tb_run[0] = 1'b1;
  base = 48'h0000_0200_0000;
  index_load[0] = base;
  half = model_half_frame(BW_5M);
  cycles(4);
  sss_group = 10;
  sss_half = 1'b0;
  sss_tdd = 1'b0;
  sss_extended = 1'b0;
  sss_ifo = 0;
  cp_residual = 16'sd100;
  cp_timing_offset = 0;
  confirm_one(0, base + 3000, 0, 1'b1, 0);
  check(state_of(0, 0) == CELL_PENDING, "first cell pending, table-ready held back");

  // a seeded cell in pending and one in track
  seed_values(0, 5, 301, base + 40000, 0, 1'b0, 1'b0, 10'h3FF);
  begin
    logic [31:0] status;
    cell_command(0, 5, 1, gen_of(0, 5), status);
    seed_values(0, 6, 302, base + 52000, 0, 1'b0, 1'b0, 10'h3FF);
    cell_command(0, 6, 1, gen_of(0, 6), status);
    cell_command(0, 6, 2, gen_of(0, 6), status);
  end
  cycles(400);

  // next search cycle: the same cells again, a search sample (4 native samples) off, later
  // occurrences, and one new peak as the control
  read_ok(car_reg(0, 16'h144), data);
  starts = data;
  send_peaks(0,
             '{
                 make_peak(0, base + 3000 + 3 * half + 4, 0),
                 make_peak(1, base + 40000 + model_pss_in_frame(BW_5M, 0, 0) + 7 * half - 8, 1),
                 make_peak(2, base + 52000 + model_pss_in_frame(BW_5M, 0, 0) + 2 * half + 8, 0),
                 make_peak(0, base + 3000 + 2 * half + 12, 0),
                 make_peak(1, base + 3000 + half + 1000, 0)
             });
  cycles(1500);
  read_ok(car_reg(0, 16'h144), data);
  check_equal(data, starts + 2, "only unmatched peaks start confirmations");
  check(state_of(0, 0) == CELL_PENDING, "pending entry kept");
  check(state_of(0, 1) == CELL_CONFIRM && table_entries[1].root == 1,
        "peak of another position starts the first confirmation");
  check(state_of(0, 2) == CELL_CONFIRM && table_entries[2].root == 0,
        "peak three search samples off, near the first cell, starts the second");
  check(state_of(0, 3) == CELL_FREE, "no third confirmation");
endtask

// Peaks a list starts confirmations for, in the order taken, from the rule of the control manual
// (Peak lists): matched peaks never, peaks within N of an entry of their root only after every
// other unmatched peak, unless the entry was taken from the same list and the peak is its
// possible delay-Doppler alias pair, and at most CONFIRM_MAX in all.
function automatic bit model_alias_pair(input int hypothesis, input int entry_hypothesis);
  int step;
  step = hypothesis - entry_hypothesis;
  return step % 2 == 0 && (step >= 4 || step <= -4) &&
      (hypothesis < 0 ? -hypothesis : hypothesis) >
      (entry_hypothesis < 0 ? -entry_hypothesis : entry_hypothesis);
endfunction

function automatic void model_confirm_order(input hoh_peak_t peaks[$], input int entry_roots[$],
                                            input longint entry_positions[$], input hoh_bw_e bw,
                                            input int confirm_max, output int taken[$]);
  longint points;
  longint half;
  bit deferred;
  int held_roots[$];
  longint held_positions[$];
  bit held_in_walk[$];
  int held_hypotheses[$];
  held_roots = entry_roots;
  held_positions = entry_positions;
  foreach (entry_roots[index]) begin
    held_in_walk.push_back(1'b0);
    held_hypotheses.push_back(0);
  end
  points = bw_fft_points(bw);
  half = model_half_frame(bw);
  taken.delete();
  deferred = 1'b0;
  for (int walk = 0; walk < 2; walk++) begin
    if (walk == 1 && !deferred) break;
    foreach (peaks[number]) begin
      bit matched;
      bit near;
      matched = 1'b0;
      near = 1'b0;
      foreach (held_roots[index]) begin
        longint gap;
        gap = ((longint'(peaks[number].index) - held_positions[index]) % half + half) % half;
        if (half - gap < gap) gap = half - gap;
        if (held_roots[index] == peaks[number].root) begin
          matched |= gap <= 2 * points / 128;
          near |= gap <= points && !(held_in_walk[index] &&
              model_alias_pair(peaks[number].hypothesis, held_hypotheses[index]));
        end
      end
      if (matched) continue;
      if (walk == 0 && near) begin
        deferred = 1'b1;
        continue;
      end
      if (taken.size() >= confirm_max) continue;
      taken.push_back(number);
      held_roots.push_back(peaks[number].root);
      held_positions.push_back(peaks[number].index);
      held_in_walk.push_back(1'b1);
      held_hypotheses.push_back(peaks[number].hypothesis);
    end
  end
endfunction

// one list on carrier 0 with entries 0 and up free, then each taken entry checked against the
// model by its root and by the rotator command of its cp plan, which names the peak's position
// and hypothesis
task automatic check_confirm_order(input hoh_peak_t peaks[$], input int held_roots[$],
                                   input longint held_positions[$], input string label);
  int taken[$];
  int first_loop;
  int symbols;
  longint half;
  longint spacing;
  longint points;
  points = bw_fft_points(tb_bw[0]);
  half = model_half_frame(tb_bw[0]);
  spacing = model_symbol(tb_bw[0]);
  symbols = regs_shadow[0][SHADOW_CONFIRM_CFG][7:4];
  model_confirm_order(peaks, held_roots, held_positions, tb_bw[0],
                      regs_shadow[0][SHADOW_CONFIRM_CFG][1:0], taken);
  first_loop = loops_seen.size();
  send_peaks(0, peaks);
  cycles(8000);
  foreach (taken[order]) begin
    hoh_peak_t peak;
    int found;
    peak = peaks[taken[order]];
    check(state_of(0, order) == CELL_CONFIRM && table_entries[order].root == peak.root,
          $sformatf("%s: entry %0d confirms peak %0d (root %0d)", label, order, taken[order],
                    peak.root));
    found = -1;
    for (int index = first_loop; index < loops_seen.size(); index++) begin
      if (found < 0 && loops_seen[index].carrier == 0 && loops_seen[index].entry == order) begin
        found = index;
      end
    end
    check(found >= 0, $sformatf("%s: rotator command of entry %0d", label, order));
    if (found >= 0) begin
      check((((longint'(loops_seen[found].effective_index) + (4 + symbols) * spacing +
               5 * points / 16 - longint'(peak.index)) % half) + half) % half == 0,
            $sformatf("%s: entry %0d placed on the position of peak %0d", label, order,
                      taken[order]));
      check(removes_offset(loops_seen[found].freq_word, real'(peak.hypothesis) / 2.0, tb_bw[0]),
            $sformatf("%s: entry %0d at the hypothesis of peak %0d", label, order, taken[order]));
    end
  end
  check(state_of(0, taken.size()) == CELL_FREE, $sformatf("%s: no further confirmation", label));
endtask

task automatic drop_confirmations(input int count);
  logic [31:0] status;
  for (int entry = 0; entry < count; entry++) begin
    cell_command(0, entry, 3, gen_of(0, entry), status);
    check(state_of(0, entry) == CELL_FREE, "confirmation dropped");
  end
  cycles(100);
endtask

// test: a strong cell of root 0 with two ridge peaks within 6 dB of it and a cell 9 dB weaker on
// root 1 at the same timing, listed below the ridge. The weaker cell is confirmed ahead of the
// ridge when the strong cell is confirmed from the same list and when it is already tracked, and
// a same-root peak beyond 128 search positions keeps its place in the list.
task automatic test_confirm_order();
  logic [31:0] status;
  longint base;
  longint frame_start;
  longint pss;
  int none_roots[$];
  longint none_positions[$];
  hoh_peak_t peaks[$];
  enable_carriers(2'b01);
  tb_bw[0] = BW_1M4;
  tb_run[0] = 1'b1;
  base = 48'h0000_0100_0000;
  index_load[0] = base;
  cycles(4);
  frame_start = base + 20000;
  pss = frame_start + model_pss_in_frame(BW_1M4, 0, 0) + 4 * model_half_frame(BW_1M4);
  peaks = '{
      make_peak(0, pss, 0),
      make_peak(0, pss - 10, 2),
      make_peak(0, pss + 40, -2),
      make_peak(1, pss, 0)
  };
  peaks[1].metric = 24'h18000;
  peaks[2].metric = 24'h14000;
  peaks[3].metric = 24'h04000;

  // strong and weaker cell found in one list
  check_confirm_order(peaks, none_roots, none_positions, "first list");
  drop_confirmations(2);

  // the strong cell tracked
  seed_values(0, 5, 300, frame_start, 0, 1'b0, 1'b0, 10'h3FF);
  cell_command(0, 5, 1, gen_of(0, 5), status);
  cell_command(0, 5, 2, gen_of(0, 5), status);
  check(state_of(0, 5) == CELL_TRACK, "strong cell tracked");
  cycles(400);
  check_confirm_order(peaks, '{0}, '{frame_start + model_pss_in_frame(BW_1M4, 0, 0)},
                      "strong cell tracked");
  drop_confirmations(2);

  // a same-root peak 300 positions away is not on the ridge
  peaks = '{make_peak(0, pss, 0), make_peak(0, pss + 300, 0), make_peak(0, pss + 40, -2),
            make_peak(1, pss, 0)};
  peaks[1].metric = 24'h18000;
  peaks[2].metric = 24'h14000;
  peaks[3].metric = 24'h04000;
  check_confirm_order(peaks, '{0}, '{frame_start + model_pss_in_frame(BW_1M4, 0, 0)},
                      "peak beyond the ridge");
endtask

// test: the first two lists of the reference model's search of three aligned sectors at 1.4 MHz
// (roots 25, 29 and 34 at one position), each with the ridge peaks of the sectors around them.
// Roots 0 and 2 lead the first list and are confirmed from it. The second list comes while both
// are in CONFIRM, and the root-1 sector, sixth in it behind matched and ridge peaks, takes the
// next entry. Its CP plan waits for a context, so only the entries are checked.
task automatic test_confirm_sectors();
  longint base;
  longint pss;
  int none_roots[$];
  longint none_positions[$];
  int taken[$];
  hoh_peak_t peaks[$];
  // root, search position (the sectors at 2238), hypothesis and metric times 1000
  int first_list[16][4] = '{
      '{0, 2238, -2, 568},
      '{2, 2237, -2, 553},
      '{2, 2248, 2, 496},
      '{0, 2288, 0, 466},
      '{0, 2211, 2, 449},
      '{2, 2307, 0, 343},
      '{1, 2238, -2, 268},
      '{1, 2227, 2, 249},
      '{2, 2179, 0, 217},
      '{1, 2297, 1, 217},
      '{2, 2297, -4, 203},
      '{0, 2261, 4, 189},
      '{2, 2317, -4, 178},
      '{1, 1816, 0, 175},
      '{0, 2161, 1, 173},
      '{1, 2271, -2, 167}
  };
  int second_list[16][4] = '{
      '{0, 2237, -2, 556},
      '{2, 2237, -2, 529},
      '{0, 2288, 0, 468},
      '{2, 2248, 2, 466},
      '{0, 2211, 2, 397},
      '{1, 2238, -2, 310},
      '{1, 2227, 2, 299},
      '{2, 2307, 1, 287},
      '{2, 2178, 0, 253},
      '{1, 2297, 1, 213},
      '{0, 2261, -4, 195},
      '{2, 2297, -3, 192},
      '{2, 2317, 3, 190},
      '{0, 2187, -3, 180},
      '{1, 2178, -4, 180},
      '{1, 1816, 0, 172}
  };
  enable_carriers(2'b01);
  tb_bw[0] = BW_1M4;
  tb_run[0] = 1'b1;
  base = 48'h0000_0100_0000;
  index_load[0] = base;
  cycles(4);
  pss = base + 20000 + model_pss_in_frame(BW_1M4, 0, 0) + 4 * model_half_frame(BW_1M4);

  foreach (first_list[number]) begin
    peaks.push_back(make_peak(first_list[number][0], pss + first_list[number][1] - 2238,
                              first_list[number][2]));
    peaks[number].metric = 24'(first_list[number][3] * 1048576 / 1000);
  end
  check_confirm_order(peaks, none_roots, none_positions, "first list");
  check(table_entries[0].root == 0 && table_entries[1].root == 2,
        "first list: the sectors of roots 0 and 2");

  peaks.delete();
  foreach (second_list[number]) begin
    peaks.push_back(make_peak(second_list[number][0],
                              pss + 2 * model_half_frame(BW_1M4) + second_list[number][1] - 2238,
                              second_list[number][2]));
    peaks[number].metric = 24'(second_list[number][3] * 1048576 / 1000);
  end
  model_confirm_order(peaks, '{0, 2}, '{pss, pss - 1}, BW_1M4,
                      regs_shadow[0][SHADOW_CONFIRM_CFG][1:0], taken);
  check(taken.size() > 0 && taken[0] == 5, "second list: the model takes the root-1 sector first");
  send_peaks(0, peaks);
  cycles(8000);
  foreach (taken[order]) begin
    check(state_of(0, 2 + order) == CELL_CONFIRM &&
              table_entries[2+order].root == peaks[taken[order]].root,
          $sformatf("second list: entry %0d confirms peak %0d (root %0d)", 2 + order, taken[order],
                    peaks[taken[order]].root));
  end
  check(state_of(0, 2 + taken.size()) == CELL_FREE, "second list: no further confirmation");
endtask

// test: the first list of the reference model's search of a 1.4 MHz cell at 0 dB and +1.53
// subcarriers. Its delay-Doppler alias two subcarriers down (hypothesis -1, 27 search positions
// later) leads the list, and the cell's own peak (hypothesis +3) follows within N samples of it.
// The own peak takes the second entry, ahead of the root-2 noise peak. With the two metrics
// swapped the alias nearer zero stays a ridge peak and the noise peak takes the second entry.
task automatic test_confirm_alias();
  longint pss;
  int none_roots[$];
  longint none_positions[$];
  hoh_peak_t peaks[$];
  // root, search position (the cell at 3926), hypothesis and metric times 10,000
  int list[16][4] = '{
      '{0, 3953, -1, 4002},
      '{0, 3926, 3, 3505},
      '{0, 3876, 1, 2474},
      '{0, 3902, -3, 2130},
      '{2, 7735, 1, 1659},
      '{0, 1485, -1, 1434},
      '{0, 4004, 1, 1405},
      '{2, 1767, 1, 1390},
      '{1, 990, -2, 1382},
      '{1, 4225, -1, 1337},
      '{0, 990, 1, 1330},
      '{0, 3851, -4, 1316},
      '{1, 9420, -3, 1315},
      '{1, 332, 2, 1277},
      '{1, 3018, 1, 1251},
      '{0, 5783, 1, 1246}
  };
  enable_carriers(2'b01);
  tb_bw[0] = BW_1M4;
  tb_run[0] = 1'b1;
  index_load[0] = 48'h0000_0100_0000;
  cycles(4);
  pss = 48'h0000_0100_0000 + 30000 + 4 * model_half_frame(BW_1M4);
  foreach (list[number]) begin
    peaks.push_back(make_peak(list[number][0], pss + list[number][1] - 3926, list[number][2]));
    peaks[number].metric = 24'(list[number][3] * 1048576 / 10000);
  end

  // alias first, own peak second
  check_confirm_order(peaks, none_roots, none_positions, "alias first");
  check(state_of(0, 1) == CELL_CONFIRM && table_entries[1].root == 0,
        "alias first: the cell's own peak takes the second entry");
  drop_confirmations(2);

  // own peak first, alias second
  peaks[0].hypothesis = 3;
  peaks[0].index = pss;
  peaks[1].hypothesis = -1;
  peaks[1].index = pss + 27;
  check_confirm_order(peaks, none_roots, none_positions, "own peak first");
  check(state_of(0, 1) == CELL_CONFIRM && table_entries[1].root == 2,
        "own peak first: the alias stays a ridge peak");
endtask

// seeds that land while the peak walk steps, compares or waits to take a peak, counted from the
// walk's state (WALK_PEAK to WALK_TAKE of hoh_peak_match)
localparam int WalkPeak = 2;
localparam int WalkTake = 7;
int seed_in_take;
logic entry5_free_q;
always @(posedge clk) begin
  if (rst_n) begin
    if (entry5_free_q && table_entries[5].state != CELL_FREE &&
        !cell_ctrl.peak_match.for_entry_q &&
        int'(cell_ctrl.peak_match.state_q) inside {[WalkPeak : WalkTake]}) begin
      seed_in_take++;
    end
    entry5_free_q <= table_entries[5].state == CELL_FREE;
  end else begin
    entry5_free_q <= 1'b1;
  end
end

// test: a firmware seed landing at any cycle of a list's walk, before or while the walk waits to
// take a peak, gets its position and leaves the peak confirmed
task automatic test_seed_during_walk();
  logic [31:0] status;
  longint base;
  longint pss;
  int delay;
  int confirmed;
  enable_carriers(2'b01);
  tb_bw[0] = BW_1M4;
  tb_run[0] = 1'b1;
  base = 48'h0000_0100_0000;
  index_load[0] = base;
  cycles(4);
  pss = base + 20000 + model_pss_in_frame(BW_1M4, 0, 0) + 4 * model_half_frame(BW_1M4);
  for (delay = 0; delay < 64; delay++) begin
    seed_values(0, 5, 302, base + 50000, 0, 1'b0, 1'b0, 10'h3FF);
    fork
      send_peaks(0, '{make_peak(0, pss, 0)});
      begin
        cycles(delay);
        cell_command(0, 5, 1, gen_of(0, 5), status);
      end
    join
    confirmed = 0;
    for (int wait_cycles = 0; wait_cycles < 4000 && confirmed == 0; wait_cycles++) begin
      @(negedge clk);
      if (state_of(0, 0) == CELL_CONFIRM) confirmed = 1;
    end
    check(confirmed == 1, $sformatf("seed %0d cycles after the list: peak confirmed", delay));
    check(state_of(0, 5) != CELL_FREE, $sformatf("seed %0d cycles after the list: entry held", delay));
    cell_command(0, 0, 3, gen_of(0, 0), status);
    cell_command(0, 5, 3, gen_of(0, 5), status);
    cycles(100);
    check(state_of(0, 0) == CELL_FREE && state_of(0, 5) == CELL_FREE, "entries dropped");
  end
  check(seed_in_take > 0, $sformatf("a seed landed during a peak's walk (%0d times)",
                                    seed_in_take));
endtask

int reseed_in_walk;

// test: an entry dropped and seeded again at a new timing while the walk finds its old position
// gets the position of the new seed, so a peak there is the entry's own and takes no confirmation
task automatic test_reseed_walk();
  logic [31:0] status;
  longint base;
  longint pss;
  int confirmed;
  enable_carriers(2'b01);
  tb_bw[0] = BW_1M4;
  tb_run[0] = 1'b1;
  base = 48'h0000_0100_0000;
  index_load[0] = base;
  axil_stall = 0;
  cycles(4);
  pss = base + 20000 + model_pss_in_frame(BW_1M4, 0, 0) + 4 * model_half_frame(BW_1M4);
  for (int delay = 0; delay < 16; delay++) begin
    longint seeded;
    seed_values(0, 5, 302, base + 50000, 0, 1'b0, 1'b0, 10'h3FF);
    cell_command(0, 5, 1, gen_of(0, 5), status);
    check_equal(status, status_word(1, 1, 0), "first seed accepted");
    seeded = state_applied[5];
    cycles(delay);

    // only the timing and the identity change, in as few writes as the commands allow
    write_ok(cell_reg(0, 5, 16'h10), 32'(base + 20000));
    write_ok(cell_reg(0, 5, 16'h1C), 303 | (10'h3FF << 16));
    write_ok(cell_reg(0, 5, 16'h20), (gen_of(0, 5) << 4) | 3);
    write_ok(cell_reg(0, 5, 16'h20), (gen_of(0, 5) << 4) | 1);
    expect_status(0, 5, status_word(1, 1, 0), "second seed accepted");
    check(state_of(0, 5) == CELL_PENDING, "entry pending with the second seed");
    if (state_applied[5] - seeded < 50) reseed_in_walk++;
    cycles(200);
    send_peaks(0, '{make_peak(0, pss, 0)});
    confirmed = 0;
    for (int wait_cycles = 0; wait_cycles < 4000 && confirmed == 0; wait_cycles++) begin
      @(negedge clk);
      if (state_of(0, 0) != CELL_FREE) confirmed = 1;
    end
    check(confirmed == 0, $sformatf(
          "seed again %0d cycles after the first: the peak of the new seed takes no entry", delay));
    if (confirmed != 0) cell_command(0, 0, 3, gen_of(0, 0), status);
    cell_command(0, 5, 3, gen_of(0, 5), status);
    cycles(100);
  end
  check(reseed_in_walk > 0, "no second seed within 50 cycles of the first");
endtask

hoh_lock_e cover_locks[2] = '{LOCK_LOST, LOCK_LOCKED};

// test: every command in CONFIRM, TRACK and LOST, and a LOST entry locked again
task automatic test_cover_states();
  logic [31:0] status;
  logic [31:0] data;
  logic [31:0] drops_before;
  logic [31:0] drops_during;
  logic [31:0] pps_count;
  logic [31:0] pps_index;
  logic [31:0] pps_phase;
  int lead;
  bit drop_met;
  bit seed_met;
  bit pilot_met;
  longint base;
  longint pss;
  int gen;
  int confirmed;
  enable_carriers(2'b01);
  tb_bw[0] = BW_1M4;
  tb_run[0] = 1'b1;
  base = 48'h0000_0100_0000;
  index_load[0] = base;
  cycles(4);

  // confirm
  pss = base + 20000 + model_pss_in_frame(BW_1M4, 0, 0) + 4 * model_half_frame(BW_1M4);
  send_peaks(0, '{make_peak(0, pss, 0)});
  confirmed = 0;
  for (int wait_cycles = 0; wait_cycles < 4000 && confirmed == 0; wait_cycles++) begin
    @(negedge clk);
    if (state_of(0, 0) == CELL_CONFIRM) confirmed = 1;
  end
  check(confirmed == 1, "peak confirmed");
  gen = gen_of(0, 0);
  seed_values(0, 0, 310, base + 50000, 0, 1'b0, 1'b0, 10'h3FF);
  cell_command(0, 0, 1, gen, status);
  check_equal(status, status_word(2, 1, 2), "seed in CONFIRM");
  cell_command(0, 0, 2, gen, status);
  check_equal(status, status_word(2, 2, 2), "table-ready in CONFIRM");
  cell_command(0, 0, 3, gen, status);
  check_equal(status, status_word(1, 3, 0), "drop in CONFIRM");
  check(state_of(0, 0) == CELL_FREE, "entry free after the drop in CONFIRM");
  cycles(100);

  // track and lost
  gen = gen_of(0, 3);
  seed_to_track(0, 3, 311, base, 0);
  cell_command(0, 3, 1, gen, status);
  check_equal(status, status_word(2, 1, 2), "seed in TRACK");
  cell_command(0, 3, 2, gen, status);
  check_equal(status, status_word(2, 2, 2), "table-ready in TRACK");
  foreach (cover_locks[step]) begin
    @(negedge clk);
    tb_track_valid = 1'b1;
    tb_track_carrier = 0;
    tb_track_entry = 3;
    tb_track_gen = gen;
    tb_track_lock = cover_locks[step];
    @(negedge clk);
    tb_track_valid = 1'b0;
    cycles(4);
    check(state_of(0, 3) == ((cover_locks[step] == LOCK_LOST) ? CELL_LOST : CELL_TRACK),
          $sformatf("state after a result with lock %s", cover_locks[step].name()));
    if (cover_locks[step] == LOCK_LOST && step == 0) begin
      cell_command(0, 3, 1, gen, status);
      check_equal(status, status_word(2, 1, 2), "seed in LOST");
      cell_command(0, 3, 2, gen, status);
      check_equal(status, status_word(2, 2, 2), "table-ready in LOST");
    end
  end
  cell_command(0, 3, 3, gen, status);
  check_equal(status, status_word(1, 3, 0), "drop in TRACK");
  check(state_of(0, 3) == CELL_FREE, "entry free after the drop in TRACK");

  // DEADLINE_DROPS read while it counts a drop every cycle
  read_ok(car_reg(0, 16'h140), drops_before);
  fork
    begin
      @(negedge clk);
      tb_deadline_drop[0] = 1'b1;
      cycles(40);
      tb_deadline_drop[0] = 1'b0;
    end
    begin
      cycles(4);
      read_ok(car_reg(0, 16'h140), drops_during);
    end
  join
  read_ok(car_reg(0, 16'h140), data);
  check_equal(data, drops_before + 40, "DEADLINE_DROPS after 40 drops");
  check(drops_during > drops_before && drops_during < drops_before + 40, "DEADLINE_DROPS read between the drops");

  // PPS group read while a new capture shows every cycle
  fork
    for (int capture = 1; capture <= 40; capture++) begin
      @(negedge clk);
      tb_pps_valid[0] = 2'b01;
      tb_pps_count[0] = capture;
      tb_pps_index[0][0] = 48'(capture) * 1000;
      tb_pps_phase[0][0] = 8'(3 * capture);
    end
    begin
      cycles(4);
      read_ok(car_reg(0, 16'h080), pps_count);
      read_ok(car_reg(0, 16'h084), pps_index);
      read_ok(car_reg(0, 16'h08C), pps_phase);
    end
  join
  check(pps_count > 0 && pps_count < 40, "PPS_COUNT read between the captures");
  check_equal(pps_index, pps_count * 1000, "PPS index of the capture counted");
  check_equal(pps_phase, (3 * pps_count) & 8'hFF, "PPS phase of the capture counted");

  // Pilot writes swept across the cycle in which a peak list takes entry 0, about 75 cycles after
  // the list. The access is checked against the state before the transition, so a write can be
  // refused only once CONFIRM shows. No AXI4-Lite stall is drawn, so that the sweep moves the
  // access one cycle at a time.
  axil_stall = 0;
  for (int delay = 60; delay < 108; delay++) begin
    logic [1:0] response;
    hoh_cell_state_e state_at_write;
    fork
      send_peaks(0, '{make_peak(0, pss, 0)});
      begin
        cycles(delay);
        state_at_write = state_of(0, 0);
        axil_write(20'h10000, 32'h0000_0001, 4'hF, response);
      end
    join
    if (state_at_write == CELL_FREE && response != 2'b00) begin
      check(state_of(0, 0) == CELL_CONFIRM, $sformatf("pilot write %0d cycles after the list refused in FREE", delay));
    end
    confirmed = 0;
    for (int wait_cycles = 0; wait_cycles < 4000 && confirmed == 0; wait_cycles++) begin
      @(negedge clk);
      if (state_of(0, 0) == CELL_CONFIRM) confirmed = 1;
    end
    check(confirmed == 1, $sformatf("pilot write %0d cycles after the list: peak confirmed", delay));
    cell_command(0, 0, 3, gen_of(0, 0), status);
    cycles(100);
  end

  // Seeds of entry 0 swept across the same cycle. A seed that meets the take is rejected on the
  // state and leaves the entry in CONFIRM.
  for (int delay = 60; delay < 108 && !seed_met; delay++) begin
    int seed_gen;
    seed_gen = gen_of(0, 0);
    seed_values(0, 0, 330, base + 50000, 0, 1'b0, 1'b0, 10'h3FF);
    fork
      send_peaks(0, '{make_peak(0, pss, 0)});
      begin
        cycles(delay);
        cell_command(0, 0, 1, seed_gen, status);
      end
      begin
        for (int wait_cycles = 0; wait_cycles < 200 && !seed_met; wait_cycles++) begin
          @(posedge clk);
          seed_met = cell_ctrl.cell_table.regs_cmd_valid_i && !cell_ctrl.cell_table.table_cmd_ready_o &&
              cell_ctrl.cell_table.confirm_hw_valid_i && cell_ctrl.cell_table.table_hw_ready_o &&
              cell_ctrl.cell_table.confirm_hw_i.op == HW_TAKE && cell_ctrl.cell_table.confirm_hw_i.target == 0 &&
              cell_ctrl.cell_table.regs_cmd_i.target == 0;
        end
      end
    join
    if (seed_met) begin
      check_equal(status, status_word(2, 1, 2), "seed meeting FREE to CONFIRM of its entry");
      check(state_of(0, 0) == CELL_CONFIRM, "entry in CONFIRM after the seed meeting its take");
    end
    cycles(4000);
    for (int entry = 0; entry < 8; entry++) begin
      if (state_of(0, entry) != CELL_FREE) cell_command(0, entry, 3, gen_of(0, entry), status);
    end
    cycles(100);
  end
  check(seed_met, "a seed met FREE to CONFIRM of its entry");

  // Pilot writes swept across a PENDING timeout of one frame, still without stalls, the wrap
  // first for a positive shift and the write first for a negative one.
  tb_running[0] = 1'b0;
  write_ok(car_reg(0, 16'h028), 32'h0100_0042);
  tb_running[0] = 1'b1;
  for (int shift = -12; shift < 16 && !pilot_met; shift++) begin
    logic [1:0] response;
    seed_values(0, 5, 340 + shift, base, 0, 1'b0, 1'b0, 10'h3FF);
    cell_command(0, 5, 1, gen_of(0, 5), status);
    check_equal(status, status_word(1, 1, 0), "seed ahead of the timeout");
    fork
      begin
        if (shift > 0) cycles(shift);
        wrap_request[0] = 1'b1;
      end
      begin
        if (shift < 0) cycles(-shift);
        axil_write(20'h15000, 32'h0000_0001, 4'hF, response);
      end
      begin
        bit access_before;
        hoh_cell_state_e state_before;
        access_before = 1'b0;
        state_before = CELL_FREE;
        for (int wait_cycles = 0; wait_cycles < 40 && !pilot_met; wait_cycles++) begin
          @(posedge clk);
          pilot_met = access_before && state_before == CELL_PENDING && state_of(0, 5) == CELL_FREE;
          access_before = regs.table_access && regs.in_pilot;
          state_before = state_of(0, 5);
        end
      end
    join
    cycles(8);
    check(response == 2'b00, $sformatf("pilot write %0d cycles from the timeout wrap accepted", shift));
    check(state_of(0, 5) == CELL_FREE, "entry freed by the pending timeout");
  end
  check(pilot_met, "a pilot write met PENDING to FREE of its entry");
  axil_stall = 3;

  // a snapshot of a cell of the stopped carrier is cancelled at once
  write_ok(20'h00140, 32'h0003_0000);
  write_ok(20'h00144, 0);
  write_ok(20'h00148, 9);
  write_ok(20'h0014C, 1);
  cycles(4);
  read_ok(20'h00150, data);
  check_equal(data, 4, "SNAP_STATUS.CANCELLED for a cell of a stopped carrier");

  // RING_RD writes swept across the cycle in which a record's write completes
  aw_stall = 0;
  w_stall  = 0;
  b_stall  = 0;
  axil_stall = 0;
  ring_setup(8, 40'h00_0002_0000);
  for (int delay = 0; delay < 128; delay++) begin
    logic [31:0] wr_before;
    logic [31:0] rd_after;
    read_ok(20'h0010C, wr_before);
    fork
      inject(make_record(100 + delay, 1'b0));
      begin
        cycles(delay);
        write_ok(20'h00110, wr_before);
      end
    join
    cycles(60);
    read_ok(20'h0010C, data);
    read_ok(20'h00110, rd_after);
    check_equal(data, (wr_before + 1) % 8, $sformatf("RING_WR after a RING_RD write %0d cycles after the record", delay));
    check_equal(rd_after, wr_before, $sformatf("RING_RD written %0d cycles after the record", delay));
  end

  // A drop aimed at the release cycle of the entry's first record, ASM_LEAD + 2 cycles after its
  // selection is due. Each attempt moves the drop by the distance the one before missed by,
  // because the command's latency is not known here.
  lead = 12;
  for (int attempt = 0; attempt < 4 && !drop_met; attempt++) begin
    longint release_at;
    longint applied_at;
    int released_before;
    int released_after;
    seed_to_track(0, 6, 410 + attempt, base, 1'b0);
    gen = gen_of(0, 6);
    while (!cell_ctrl.record_asm.rel_pending_q[6]) @(negedge clk);
    released_before = 0;
    foreach (records_seen[index]) if (records_seen[index].record.w0.entry == 6) released_before++;
    release_at = now + longint'(cell_ctrl.record_asm.rel_cycle_q[6] - cell_ctrl.record_asm.now_q) + ASM_LEAD + 2;
    cycles(int'(release_at - now) - lead);
    fork
      cell_command(0, 6, 3, gen, status);
      begin
        while (state_of(0, 6) != CELL_FREE) @(negedge clk);
        applied_at = now - 1;
      end
      begin
        while (!(cell_ctrl.record_asm.out_valid_q[ASM_LEAD-5] && cell_ctrl.record_asm.release_cell == 6))
          @(negedge clk);
        release_at = now;
      end
    join
    check_equal(status, status_word(1, 3, 0), "drop aimed at a record release");
    cycles(200);
    released_after = 0;
    foreach (records_seen[index]) if (records_seen[index].record.w0.entry == 6) released_after++;
    check_equal(released_after - released_before, (applied_at >= release_at) ? 1 : 0,
                $sformatf("record released with a drop %0d cycles from its release", applied_at - release_at));
    drop_met = applied_at == release_at;
    lead += int'(applied_at - release_at);
  end
  check(drop_met, "a drop applied in the release cycle of its entry's record");
endtask

// test: confirmation jobs wait until the queue has room for all of them
task automatic test_dr8_confirm_room();
  int first;
  longint peak;
  longint last_cp;
  longint timing;
  longint pss;
  int symbols;
  enable_carriers(2'b01);
  tb_bw[0] = BW_20M;
  tb_run[0] = 1'b1;
  index_load[0] = 48'h10_0000;
  cycles(4);
  symbols = regs_shadow[0][SHADOW_CONFIRM_CFG][7:4];
  tb_confirm_room = QUEUE_SLOT_W'(symbols - 1);
  first = jobs_seen.size();
  peak = near_peak(BW_20M);
  send_peaks(0, '{make_peak(0, peak, 0)});

  // the cp windows are all captured while the room is short by one
  last_cp = peak - 5 * model_symbol(BW_20M) - 5 * 2048 / 16 + 5 * 2048 / 2;
  while (signed48(tb_index[0] - last_cp) < 0) @(negedge clk);
  cycles(3000);
  check(state_of(0, 0) == CELL_CONFIRM, "entry in confirm");
  check_equal(jobs_seen.size(), first, "cp jobs queued without room for all of them");
  check(loops_seen.size() == 1, "rotator set prior the room check");
  tb_confirm_room = QUEUE_SLOT_W'(symbols);
  cycles(300);
  check_equal(jobs_seen.size(), first + symbols, "cp jobs queued once room for all of them");
  check_captured(first, symbols);

  // fd phase needs ten places with both hints open
  @(negedge clk);
  timing = jobs_seen[first+symbols-1].job.start_index + 640;
  tb_cp_valid = 1'b1;
  tb_cp = '0;
  tb_cp.entry = 0;
  tb_cp.gen = gen_of(0, 0);
  tb_cp.valid = 1'b1;
  set_cp_timings(tb_cp, timing + 5 * model_symbol(BW_20M), BW_20M, '{16, 0, 0});
  @(negedge clk);
  tb_cp_valid = 1'b0;
  tb_confirm_room = 9;
  pss = timing + 5 * model_symbol(BW_20M) + model_half_frame(BW_20M);
  while (signed48(pss - model_sss_before(BW_20M, 0) - tb_index[0]) <= 64) begin
    pss += model_half_frame(BW_20M);
  end
  while (signed48(tb_index[0] - pss - 2048) < 0) @(negedge clk);
  cycles(3000);
  check_equal(jobs_seen.size(), first + symbols, "sss jobs queued without room for ten");

  // room comes only once the earliest sss window is more than half the store old, so the
  // windows move to the next occurrence rather than being queued for overwritten samples
  tb_confirm_room = 10;
  cycles(600);
  check_equal(jobs_seen.size(), first + symbols,
              "no job queued on an occurrence nearly overwritten");
  pss += model_half_frame(BW_20M);
  while (signed48(tb_index[0] - pss - 2048) < 0) @(negedge clk);
  cycles(600);
  check_equal(jobs_seen.size(), first + symbols + 10, "sss and pss jobs queued with room for ten");
  check_equal(jobs_seen[first+symbols+9].job.start_index, pss, "pss window on the next occurrence");
  check_captured(first + symbols, 10);

  // at most CONFIRM_MAX confirmations start on one list
  tb_confirm_room = 0;
  send_peaks(0,
             '{
                 make_peak(0, 48'h10_0000 + 20000, 0),
                 make_peak(1, 48'h10_0000 + 30000, 0),
                 make_peak(2, 48'h10_0000 + 40000, 0)
             });
  cycles(1500);
  check(state_of(0, 1) == CELL_CONFIRM && state_of(0, 2) == CELL_CONFIRM && state_of(0, 3
        ) == CELL_FREE, "two confirmations from a list of three");
endtask

// record monitor
typedef struct {
  hoh_record_t record;
  bit snapshot;
  longint cycle;
} rec_log_t;
rec_log_t records_seen[$];

always @(negedge clk) begin
  if (rst_n && rec_valid) begin
    rec_log_t entry;
    entry.record = rec.record;
    entry.snapshot = rec.snapshot;
    entry.cycle = now;
    records_seen.push_back(entry);
  end
end

// last sample of the window of the last reference symbol, from the symbol lengths
function automatic longint model_last(hoh_bw_e bw, bit extended_cp, int backoff, int slot);
  longint points;
  longint position;
  int last_symbol;
  int limit;
  points = bw_fft_points(bw);
  last_symbol = extended_cp ? 3 : 4;
  position = slot * points * 15 / 2;
  for (int symbol = 0; symbol <= last_symbol; symbol++) begin
    longint prefix;
    prefix = extended_cp ? points / 4 : (symbol == 0 ? points * 10 / 128 : points * 9 / 128);
    position += prefix;
    if (symbol < last_symbol) position += points;
  end
  limit = points * 9 / 128 / 2;
  if (backoff > limit) backoff = limit;
  return position - backoff + points - 1;
endfunction

// first slot end at or after an index, on the frames of a cell
function automatic longint first_slot_end(input hoh_bw_e bw, input bit extended_cp,
                                          input int backoff, input longint frame_of,
                                          input longint from);
  longint frame;
  longint base;
  frame = 20 * bw_slot_samples(bw);
  base  = wrap48(from - (((signed48(from - frame_of) % frame) + frame) % frame));
  for (int slot = 0; slot <= 20; slot++) begin
    longint slot_end;
    slot_end = wrap48(base + model_last(bw, extended_cp, backoff, slot));
    if (signed48(slot_end - from) >= 0) return slot_end;
  end
  return -1;
endfunction

// wait for records, up to a cycle limit, so that a schedule gone astray fails a check
task automatic wait_records(input int from, input int count, input int entry,
                            input longint limit);
  longint stop_cycle;
  int seen;
  stop_cycle = now + limit;
  do begin
    @(negedge clk);
    seen = 0;
    for (int index = from; index < records_seen.size(); index++) begin
      if (entry < 0 || records_seen[index].record.w0.entry == entry) seen++;
    end
  end while (seen < count && now < stop_cycle);
endtask

// slots given a measurement, shared with the fork below
int meas_slots[int];
int no_path_slots[int];
int earlier_slots[int];
int discard_slots[int];
longint meas_frame[int];

// test: records of tracked cells released exactly D after the tick of their last sample
task automatic test_record_release(input hoh_bw_e bw, input bit extended_cp, input int backoff,
                                   input int slots, input longint start_index = 48'hFFFF_FFFF_0000,
                                   input longint frame_offset = 1234,
                                   input bit expect_crossing = 1'b0);
  longint frame_start;
  longint frame;
  longint slot_cycles;
  longint wait_end;
  longint ready_index[int];
  longint seed_freq[int];
  int entry_a;
  int entry_b;
  int first;
  int crossings;
  int no_path_seen;
  int discard_seen;
  enable_carriers(2'b01);
  tb_bw[0] = bw;
  write_ok(car_reg(0, 16'h030), backoff);
  frame = 20 * bw_slot_samples(bw);
  slot_cycles = bw_slot_samples(bw) * bw_cycles_per_sample(bw);
  frame_start = wrap48(start_index - 3 * frame + frame_offset);
  index_load[0] = start_index;
  tb_pps_valid[0] = 2'b11;
  tb_pps_index[0][0] = wrap48(start_index + 5 * frame);
  tb_pps_index[0][1] = wrap48(start_index - 100);
  tb_pps_phase[0][0] = 8'd7;
  tb_pps_phase[0][1] = 8'd3;
  tb_pps_count[0] = 32'd42;
  tb_run[0] = 1'b1;
  tb_running[0] = 1'b1;
  cycles(4);
  entry_a = 2;
  entry_b = 6;
  seed_freq[entry_a] = -65536 - 12345;
  seed_freq[entry_b] = 3 * 65536 + 20000;
  seed_to_track(0, entry_a, 55, frame_start, extended_cp, seed_freq[entry_a]);
  ready_index[entry_a] = tb_index[0];
  seed_to_track(0, entry_b, 56, wrap48(frame_start - 1000 * frame), extended_cp,
                seed_freq[entry_b]);
  ready_index[entry_b] = tb_index[0];
  first = records_seen.size();

  // measurements for some slots, in time, with a track result for each
  wait_end = now + (slots + 4) * slot_cycles;
  fork
    begin
      int sent;
      sent = 0;
      while (sent < slots / 2) begin
        int slot;
        longint target;
        longint frame_now;
        frame_now = frame_start + ((signed48(tb_index[0] - frame_start) / frame) * frame);
        slot = (signed48(tb_index[0] - frame_now) / bw_slot_samples(bw) + 1) % 20;
        if (slot == 0) frame_now += frame;
        target = wrap48(frame_now + model_last(bw, extended_cp, backoff, slot));
        while (signed48(tb_index[0] - target) < 0) @(negedge clk);
        cycles(5000);
        @(negedge clk);
        tb_meas_valid = 1'b1;
        tb_meas = '0;
        tb_meas.carrier = 0;
        tb_meas.entry = entry_a;
        tb_meas.gen = gen_of(0, entry_a);
        tb_meas.slot = slot;
        tb_meas.timing_valid = sent != 1;
        tb_meas.rs_power = -16'sd1000 - slot;
        tb_meas.noise = -16'sd3000;
        tb_meas.sinr = 16'sd2000 - slot;
        tb_meas.delay_spread = 16'd300 + slot;
        tb_track_valid = 1'b1;
        tb_track_carrier = 0;
        tb_track_entry = entry_a;
        tb_track_gen = gen_of(0, entry_a);
        tb_track_slot = slot;
        tb_track_frame_start = wrap48(frame_now);
        tb_track_frame_frac = 8'd77;
        tb_track_freq = 32'sd5000;
        tb_track_word = 32'h1234;
        tb_track_lock = LOCK_LOCKED;
        tb_track_timing_valid = 1'b1;
        tb_track_freq_valid = 1'b1;
        tb_track_timing_error = 16'sd9;
        tb_track_freq_error = -16'sd4;
        tb_track_earlier_set = sent == 0 || sent == 2;
        meas_frame[slot] = wrap48(frame_now);

        // The second slot finds no first path, so the loops coast in holdover. The first slot is
        // measured on the set before the loops' latest and the third on an older one, which the
        // loops do not use.
        if (sent == 1 || sent == 2) begin
          tb_track_lock = LOCK_HOLDOVER;
          tb_track_timing_valid = 1'b0;
          tb_track_freq_valid = 1'b0;
          tb_track_timing_error = '0;
          tb_track_freq_error = '0;
          if (sent == 1) no_path_slots[slot] = 1;
          else discard_slots[slot] = 1;
        end else begin
          meas_slots[slot] = 1;
          if (sent == 0) earlier_slots[slot] = 1;
        end
        @(negedge clk);
        tb_meas_valid  = 1'b0;
        tb_track_valid = 1'b0;
        tb_track_earlier_set = 1'b0;
        sent++;
        cycles(bw_slot_samples(bw) * bw_cycles_per_sample(bw) / 2);
      end
    end
    begin
      wait_records(first, 2 * slots, -1, (slots + 4) * slot_cycles);
    end
  join_any
  disable fork;
  wait_records(first, 2 * slots, -1, wait_end - now);
  check(records_seen.size() >= first + 2 * slots, $sformatf(
        "%0d of %0d records released", records_seen.size() - first, 2 * slots));

  // every record against the model
  crossings = 0;
  no_path_seen = 0;
  discard_seen = 0;
  begin
    int last_slot[int];
    bit measured_before[int];
    for (int index = first; index < records_seen.size(); index++) begin
      hoh_record_t record;
      int entry;
      longint expected_last;
      longint frame_of;
      longint tick;
      longint latency;
      longint pps_offset;
      record = records_seen[index].record;
      entry  = record.w0.entry;
      check(entry == entry_a || entry == entry_b, "record of a tracked entry");
      check_equal(record.w0.carrier, 0, "carrier");
      check_equal(record.w0.cell_id, entry == entry_a ? 55 : 56, "identity");
      check_equal(record.w0.bw, bw, "bandwidth");
      check_equal(record.w0.extended_cp, extended_cp, "prefix");
      check_equal(record.w0.seq_number,
                  (records_seen[first].record.w0.seq_number + index - first) % 65536,
                  "sequence number");
      frame_of = (entry == entry_a) ? frame_start : frame_start - 1000 * frame;

      // the first slot is the first one ending after table-ready, give or take the arming time
      if (!last_slot.exists(entry)) begin
        longint slot_end;
        slot_end = first_slot_end(bw, extended_cp, backoff, frame_of, ready_index[entry] - 64);
        check(record.w7.last_index == slot_end ||
                  (signed48(slot_end - ready_index[entry]) < 64 &&
                   record.w7.last_index == wrap48(slot_end + bw_slot_samples(bw))),
              $sformatf("first slot of entry %0d ends at 0x%0h, model 0x%0h", entry,
                        record.w7.last_index, slot_end));
      end
      if (last_slot.exists(entry))
        check_equal(record.w0.slot, (last_slot[entry] + 1) % 20, "next slot");
      last_slot[entry] = record.w0.slot;
      if (record.w1.frame_start[23:0] > record.w7.last_index[23:0]) crossings++;

      // last index and release cycle
      check_equal(signed48(record.w1.frame_start - frame_of) % frame, 0,
                  "frame start on the cell's frames");
      check_equal(wrap48(record.w7.last_index - record.w1.frame_start), model_last(
                  bw, extended_cp, backoff, record.w0.slot), "last index of the slot");
      if (tick_cycle[0].exists(record.w7.last_index)) begin
        tick = tick_cycle[0][record.w7.last_index];
        latency = records_seen[index].cycle - tick;
        check_equal(latency, bw_record_latency(bw
                    ) + (entry == entry_b && records_seen[index-1].cycle == records_seen[index
                         ].cycle - 1 && records_seen[index-1].record.w0.entry == entry_a ? 1 : 0),
                    $sformatf("release latency of entry %0d slot %0d", entry, record.w0.slot));
      end else begin
        check(0, "record of an index never ticked");
      end

      // flags and measurement fields
      if (entry == entry_a && meas_slots.exists(record.w0.slot)) begin
        check_equal(record.w0.flags[4:0], 5'b11000, "measured flags");
        check_equal(record.w0.flags[REC_FLAG_EARLIER_SET], earlier_slots.exists(record.w0.slot),
                    "EARLIER_SET of a measured slot");
        check_equal($unsigned(record.w5.rs_power), 16'(-1000 - record.w0.slot), "rs power");
        check_equal($unsigned(record.w5.sinr), 16'(2000 - record.w0.slot), "sinr");
        check_equal(record.w5.delay_spread, 300 + record.w0.slot, "delay spread");
        check_equal($unsigned(record.w6.timing_error), 9, "timing error");
        check_equal($unsigned(record.w6.freq_error), 16'hFFFC, "freq error");
        check_equal(record.w1.frame_frac, 77, "frame fraction");
        check_equal($unsigned(record.w4.freq_offset), 5000, "frequency offset");
        check_equal(record.w4.freq_word, 32'h1234, "frequency word");
        check_equal(record.w0.lock, LOCK_LOCKED, "lock");
        check_equal(record.w1.frame_start, meas_frame[record.w0.slot], "measured frame start");
        measured_before[entry] = 1'b1;
      end else begin
        // coasting: the last loop word, or the loaded word before the first loop result
        check_equal(record.w4.freq_word, measured_before.exists(entry) ? 32'h1234 :
                        load_word_of(seed_freq[entry], bw), "coasting frequency word");
        check_equal($unsigned(record.w4.freq_offset), measured_before.exists(entry) ? 5000 :
                        $unsigned(32'(seed_freq[entry])), "coasting frequency offset");
        check(
            record.w0.lock == (entry == entry_a && meas_slots.size() > 0 ? LOCK_HOLDOVER :
                                   LOCK_ACQUIRING) || record.w0.lock == LOCK_ACQUIRING,
            "lock without measurement");
        check_equal(record.w0.flags[4:0], 5'b00100, "no measurement flags");
        check_equal(record.w0.flags[REC_FLAG_EARLIER_SET],
                    entry == entry_a && discard_slots.exists(record.w0.slot),
                    "EARLIER_SET of a slot without measurement");
        check_equal($unsigned(record.w5.rs_power), 16'h8000, "power without measurement");
        check_equal($unsigned(record.w5.noise), 16'h8000, "noise without measurement");
        check_equal($unsigned(record.w5.sinr), 16'h8000, "sinr without measurement");
        check_equal(record.w5.delay_spread, 0, "spread without measurement");
        check_equal(record.w6, 0, "errors without measurement");
        if (entry == entry_a && (no_path_slots.exists(record.w0.slot) ||
                                 discard_slots.exists(record.w0.slot))) begin
          check_equal(record.w0.lock, LOCK_HOLDOVER, "lock without a first path");
          check_equal(record.w1.frame_start, meas_frame[record.w0.slot], "frame start without a first path");
          if (no_path_slots.exists(record.w0.slot)) no_path_seen++;
          else discard_seen++;
        end
      end

      // pps: the later capture at or prior the frame start
      if (signed48(record.w1.frame_start - tb_pps_index[0][0]) >= 0) begin
        pps_offset = signed48(record.w1.frame_start - tb_pps_index[0][0]);
        check_equal(record.w2.pps_count, 42, "pps count of the latest capture");
        check_equal(record.w2.pps_phase, 7, "pps phase of the latest capture");
      end else if (signed48(record.w1.frame_start - tb_pps_index[0][1]) >= 0) begin
        pps_offset = signed48(record.w1.frame_start - tb_pps_index[0][1]);
        check_equal(record.w2.pps_count, 41, "pps count of the earlier capture");
        check_equal(record.w2.pps_phase, 3, "pps phase of the earlier capture");
      end
      if (signed48(record.w1.frame_start - tb_pps_index[0][1]) >= 0) begin
        check_equal(record.w0.flags[REC_FLAG_PPS_VALID], 1, "pps valid");
        check_equal(wrap48(record.w3.pps_offset), wrap48(pps_offset), "pps offset");
      end else begin
        check_equal(record.w0.flags[REC_FLAG_PPS_VALID], 0, "pps invalid");
        check_equal(record.w2, 0, "pps fields without a capture");
      end
    end
  end
  if (expect_crossing) check(crossings > 0, "no record with its frame start below a 2^24 step");
  check(no_path_seen == no_path_slots.size() && no_path_seen > 0,
        $sformatf("%0d records of %0d slots without a first path", no_path_seen, no_path_slots.size()));
  check(discard_seen == discard_slots.size(),
        $sformatf("%0d records of %0d slots on a set the loops no longer keep", discard_seen,
                  discard_slots.size()));

  // a new occupant of entry a coasts on its own loaded word, not on the last one of entry a
  begin
    logic [31:0] status;
    longint new_freq;
    int count;
    new_freq = 2 * 65536 - 7000;
    cell_command(0, entry_a, 3, gen_of(0, entry_a), status);
    check_equal(status, status_word(1, 3, 0), "drop accepted");
    first = records_seen.size();
    seed_to_track(0, entry_a, 57, frame_start, extended_cp, new_freq);
    wait_records(first, 2, entry_a, 4 * slot_cycles);
    count = 0;
    for (int index = first; index < records_seen.size(); index++) begin
      hoh_record_t record;
      record = records_seen[index].record;
      if (record.w0.entry == entry_a) begin
        count++;
        check_equal(record.w0.cell_id, 57, "identity of the new occupant");
        check_equal(record.w0.flags[REC_FLAG_NO_MEAS], 1, "new occupant without measurement");
        check_equal(record.w4.freq_word, load_word_of(new_freq, bw),
                    "frequency word of the new occupant");
        check_equal($unsigned(record.w4.freq_offset), $unsigned(32'(new_freq)),
                    "frequency offset of the new occupant");
      end
    end
    check(count >= 2, $sformatf("%0d records of the new occupant", count));
  end
endtask

// record latency per bandwidth, interface manual (Record latency)
function automatic longint manual_latency(input hoh_bw_e bw);
  case (bw)
    BW_1M4:  return 54272;
    BW_3M:   return 55296;
    BW_5M:   return 57856;
    BW_10M:  return 62976;
    BW_15M:  return 74240;
    default: return 82432;
  endcase
endfunction

// first slot whose last index is at or after the command index, over the cell's frames
function automatic void model_first_slot(input hoh_bw_e bw, input longint frame_of,
                                         input longint command, output int slot,
                                         output longint last);
  longint frame;
  longint base;
  frame = 20 * bw_slot_samples(bw);
  base  = wrap48(command - frame - (((signed48(command - frame_of) % frame) + frame) % frame));
  slot  = -1;
  last  = -1;
  for (int count = 0; count < 60 && slot < 0; count++) begin
    longint slot_end;
    slot_end = wrap48(base + (count / 20) * frame + model_last(bw, 1'b0, 0, count % 20));
    if (signed48(slot_end - command) >= 0) begin
      slot = count % 20;
      last = slot_end;
    end
  end
endfunction

// slot ends found passed at their tick, whose release cycle is formed from the tick gaps
int late_fires;
always @(posedge clk) begin
  if (rst_n) late_fires += $countones(cell_ctrl.record_asm.record_slots.late3_valid_q);
end

// test: table-ready a few samples before a slot ends gives that slot the first record, released
// D after the tick of its last index with its measurement
task automatic test_record_first();
  hoh_bw_e bws[3] = '{BW_1M4, BW_20M, BW_15M};
  int slots[3][5] = '{'{11, 14, 17, 19, 0}, '{10, 16, 19, 0, 5}, '{12, 18, 0, 7, 3}};
  int leads[3][5] = '{'{11, 4, 12, 7, 9}, '{9, 4, 12, 6, 5}, '{10, 4, 12, 8, 6}};
  int entry;
  enable_carriers(2'b01);
  write_ok(car_reg(0, 16'h030), 0);
  entry = 0;
  for (int bw_index = 0; bw_index < 3; bw_index++) begin
    hoh_bw_e bw;
    longint margin;
    bw = bws[bw_index];
    margin = (bw == BW_1M4) ? 20 : 200;
    tb_run[0] = 1'b0;
    tb_bw[0] = bw;
    // the first placement of each bandwidth takes its last index across the index wrap
    index_load[0] = wrap48(-margin - 5);
    tb_run[0] = 1'b1;
    tb_running[0] = 1'b1;
    cycles(4);
    for (int trial = 0; trial < 5; trial++) begin
      logic [31:0] status;
      logic [ 1:0] response;
      longint planned;
      longint frame_start;
      longint command;
      longint expected_last;
      longint release_cycle;
      int expected_slot;
      int slot;
      int lead;
      int first;
      int found;
      slot = slots[bw_index][trial];
      lead = leads[bw_index][trial];

      // frame start that puts the slot's last index a little ahead
      planned = wrap48(tb_index[0] + margin + lead);
      frame_start = wrap48(planned - model_last(bw, 1'b0, 0, slot));
      seed_values(0, entry, 100 + entry, frame_start, 0, 1'b0, 1'b0, 10'h3FF);
      cell_command(0, entry, 1, gen_of(0, entry), status);
      check_equal(status, status_word(1, 1, 0), "seed accepted");
      while (signed48(planned - lead - tb_index[0]) > 0) @(negedge clk);
      first = records_seen.size();
      axil_write(cell_reg(0, entry, 16'h20), (gen_of(0, entry) << 4) | 2, 4'hF, response);
      command = tb_index[0];
      check(response == 2'b00, "table-ready accepted");
      check(signed48(planned - command) >= 4 && signed48(planned - command) <= 12, $sformatf(
            "%s slot %0d: last index %0d samples after the command", bw.name(), slot,
            signed48(planned - command)));

      model_first_slot(bw, frame_start, command, expected_slot, expected_last);
      check_equal(expected_slot, slot, "model first slot");

      // a measurement of the slot, after its last index and well before its release
      while (signed48(tb_index[0] - expected_last) < 0) @(negedge clk);
      cycles(2000);
      @(negedge clk);
      tb_meas_valid = 1'b1;
      tb_meas = '0;
      tb_meas.carrier = 0;
      tb_meas.entry = entry;
      tb_meas.gen = gen_of(0, entry);
      tb_meas.slot = expected_slot;
      tb_meas.timing_valid = 1'b1;
      tb_meas.rs_power = -16'sd1100 - expected_slot;
      tb_meas.noise = -16'sd3000;
      tb_meas.sinr = 16'sd1500;
      tb_meas.delay_spread = 16'd200;
      tb_track_valid = 1'b1;
      tb_track_carrier = 0;
      tb_track_entry = entry;
      tb_track_gen = gen_of(0, entry);
      tb_track_slot = expected_slot;
      tb_track_frame_start = wrap48(expected_last - model_last(bw, 1'b0, 0, expected_slot));
      tb_track_frame_frac = 8'd0;
      tb_track_freq = 32'sd0;
      tb_track_word = 32'h0;
      tb_track_lock = LOCK_ACQUIRING;
      tb_track_timing_valid = 1'b1;
      tb_track_freq_valid = 1'b1;
      tb_track_timing_error = -16'sd64;
      tb_track_freq_error = 16'sd0;
      @(negedge clk);
      tb_meas_valid  = 1'b0;
      tb_track_valid = 1'b0;

      // the first record of the entry
      release_cycle = tick_cycle[0][expected_last] + manual_latency(bw);
      while (now < release_cycle + 200) @(negedge clk);
      found = 0;
      for (int index = first; index < records_seen.size() && found == 0; index++) begin
        hoh_record_t record;
        record = records_seen[index].record;
        if (record.w0.entry == entry) begin
          found = 1;
          check_equal(record.w0.slot, expected_slot, $sformatf(
                      "%s, last index %0d samples after the command: first slot", bw.name(),
                      signed48(expected_last - command)));
          check_equal(record.w7.last_index, expected_last, "last index of the first record");
          check_equal(records_seen[index].cycle, release_cycle, "release cycle of the first record");
          check_equal(record.w0.flags[REC_FLAG_NO_MEAS], 0, "first record measured");
          check_equal($unsigned(record.w5.rs_power), $unsigned(16'(-1100 - expected_slot)),
                      "measurement of the first record");
          check_equal($unsigned(record.w6.timing_error), 16'hFFC0, "timing error of the first record");
        end
      end
      check(found == 1, $sformatf("%s slot %0d: a record by the release cycle", bw.name(),
                                  expected_slot));

      cell_command(0, entry, 3, gen_of(0, entry), status);
      check_equal(status, status_word(1, 3, 0), "drop accepted");
      entry = (entry + 1) % 8;
    end
  end
  check(late_fires > 0, "no first slot found passed at its tick");
endtask

// cycle in which each entry's last generation and state change was applied, seen one cycle later
longint gen_applied[NUM_CELLS];
longint state_applied[NUM_CELLS];
always @(negedge clk) begin
  static int last_gen[NUM_CELLS];
  static hoh_cell_state_e last_state[NUM_CELLS];
  for (int index = 0; index < NUM_CELLS; index++) begin
    if (rst_n && table_entries[index].gen != last_gen[index]) gen_applied[index] = now - 1;
    if (rst_n && table_entries[index].state != last_state[index]) state_applied[index] = now - 1;
    last_gen[index] = table_entries[index].gen;
    last_state[index] = table_entries[index].state;
  end
end

// release cycles of a group due at one cycle, interface manual (Record latency): each record is
// placed 8 cycles before its release cycle, the lowest entry not yet placed first, a drop applied
// before the placement withdraws the record, and a placed record is released unless the drop is
// applied before its release cycle; -1 marks a record not released
function automatic void model_group(input int members[$], input longint due,
                                    input longint dropped[int], output longint released[int]);
  int remaining[$];
  int position;
  remaining = members;
  position  = 0;
  released.delete();
  while (remaining.size() > 0) begin
    longint place;
    int kept[$];
    place = due - 8 + position;
    foreach (remaining[index]) begin
      if (dropped.exists(remaining[index]) && dropped[remaining[index]] < place) begin
        released[remaining[index]] = -1;
      end else begin
        kept.push_back(remaining[index]);
      end
    end
    remaining = kept;
    if (remaining.size() > 0) begin
      int entry;
      longint cycle;
      entry = remaining.pop_front();
      cycle = due + position;
      released[entry] = (dropped.exists(entry) && dropped[entry] < cycle) ? -1 : cycle;
      position++;
    end
  end
endfunction

// check every member's record of the slot ending at last against the model
task automatic check_group(input int members[$], input longint last, input longint dropped[int],
                           input string phase);
  longint released[int];
  longint due;
  while (signed48(tb_index[0] - last) < 0) @(negedge clk);
  due = tick_cycle[0][last] + manual_latency(BW_20M);
  model_group(members, due, dropped, released);
  while (now < due + 20) @(negedge clk);
  foreach (released[entry]) begin
    int found;
    found = 0;
    foreach (records_seen[index]) begin
      if (records_seen[index].record.w7.last_index == last &&
          records_seen[index].record.w0.entry == entry) begin
        found++;
        check_equal(records_seen[index].cycle, released[entry], $sformatf(
                    "%s: release cycle of entry %0d (group due at %0d)", phase, entry, due));
      end
    end
    check_equal(found, released[entry] >= 0 ? 1 : 0, $sformatf(
                "%s: records of entry %0d", phase, entry));
  end
endtask

// test: four entries on one timing make a group of records due in one cycle, and a drop of the
// lowest between the tick and the release takes no release cycle from the others
task automatic test_drop_group();
  int members[$] = '{0, 1, 2, 3};
  longint dropped[int];
  longint frame_start;
  longint slot_samples;
  longint last;
  longint due;
  logic [31:0] status;
  enable_carriers(2'b01);
  tb_bw[0] = BW_20M;
  write_ok(car_reg(0, 16'h030), 0);
  index_load[0] = 48'h10_0000;
  tb_run[0] = 1'b1;
  tb_running[0] = 1'b1;
  cycles(4);
  frame_start  = 48'h0F_0000;
  slot_samples = bw_slot_samples(BW_20M);
  foreach (members[index]) seed_to_track(0, members[index], 101 + index, frame_start, 1'b0);

  // every entry is tracked before this slot ends
  last = first_slot_end(BW_20M, 1'b0, 0, frame_start, wrap48(tb_index[0] + 64));
  check_group(members, last, dropped, "whole group");

  // the lowest entry dropped well after the tick of the next slot's last index
  last = wrap48(last + slot_samples);
  while (signed48(tb_index[0] - last) < 0) @(negedge clk);
  cycles(20000);
  cell_command(0, 0, 3, gen_of(0, 0), status);
  check_equal(status, status_word(1, 3, 0), "drop of entry 0 accepted");
  dropped[0] = gen_applied[0];
  due = tick_cycle[0][last] + manual_latency(BW_20M);
  check(dropped[0] > tick_cycle[0][last] && dropped[0] < due - 8,
        "drop of entry 0 between the tick and the placement");
  check_group(members, last, dropped, "lowest dropped");

  // the next lowest dropped inside the assembly lead keeps its cycle, unreleased
  last = wrap48(last + slot_samples);
  while (signed48(tb_index[0] - last) < 0) @(negedge clk);
  due = tick_cycle[0][last] + manual_latency(BW_20M);
  while (now < due - 60) @(negedge clk);
  held_write_begin(cell_reg(0, 1, 16'h20), (gen_of(0, 1) << 4) | 3);
  while (now < due - 8) @(negedge clk);
  held_write_release();
  expect_status(0, 1, status_word(1, 3, 0), "drop of entry 1 accepted");
  dropped[1] = gen_applied[1];
  check(dropped[1] >= due - 8 && dropped[1] < due, $sformatf(
        "drop of entry 1 in cycle %0d, inside the lead of the group due at %0d", dropped[1], due));
  check_group(members, last, dropped, "dropped inside the lead");
endtask

// ring tests: records fed to the master, firmware reads them back
hoh_rec_entry_t injected[$];
int consumed;
int ring_size;
longint ring_base;

function automatic hoh_rec_entry_t make_record(input int number, input bit snapshot);
  hoh_rec_entry_t entry;
  for (int word = 0; word < 8; word++) begin
    entry.record[64*word+:64] = {$urandom, $urandom};
  end
  entry.record.w0.seq_number = number;
  entry.snapshot = snapshot;
  return entry;
endfunction

task automatic inject(input hoh_rec_entry_t entry);
  @(negedge clk);
  tb_rec_valid = 1'b1;
  tb_rec = entry;
  injected.push_back(entry);
  @(negedge clk);
  tb_rec_valid = 1'b0;
endtask

task automatic ring_setup(input int size, input longint base);
  ring_size   = size;
  ring_base   = base;
  tb_rec_mode = 1'b1;
  write_ok(20'h00100, base[31:0]);
  write_ok(20'h00104, base[39:32]);
  write_ok(20'h00108, size);
  write_ok(20'h00114, 1);
  consumed = 0;
endtask

// firmware: read every record between RING_RD and RING_WR and check it is the next one kept
task automatic ring_drain(ref int next_expected, input bit check_order);
  logic [31:0] wr;
  logic [31:0] rd;
  read_ok(20'h0010C, wr);
  read_ok(20'h00110, rd);
  while (rd != wr) begin
    hoh_record_t record;
    for (int word = 0; word < 8; word++) begin
      longint address;
      address = (ring_base + 64 * rd + 8 * word) >> 3;
      check(memory.exists(address), "ring slot written");
      record[64*word+:64] = memory[address];
    end
    while (next_expected < injected.size() &&
             injected[next_expected].record.w0.seq_number != record.w0.seq_number) begin
      next_expected++;
    end
    check(next_expected < injected.size(), "record found in the order written");
    if (next_expected < injected.size()) begin
      check(record == injected[next_expected].record, "record contents");
      next_expected++;
    end
    consumed++;
    rd = (rd + 1) % ring_size;
    write_ok(20'h00110, rd);
  end
endtask

task automatic drops(output int full, output int stop, output int queue);
  logic [31:0] data;
  read_ok(20'h00120, data);
  full = data;
  read_ok(20'h00124, data);
  stop = data;
  read_ok(20'h00128, data);
  queue = data;
endtask

// test: a record released k cycles after the previous B raises awvalid at b + 4 or at its release
task automatic test_ring_settle();
  int next;
  aw_stall = 0;
  w_stall  = 0;
  b_stall  = 0;
  ring_setup(8, 40'h12_3456_7000);
  next = 0;
  for (int k = 0; k <= 6; k++) begin
    int since_b;
    int since_release;
    inject(make_record(2 * k, 1'b0));
    do @(negedge clk); while (!(m_axi_bvalid && m_axi_bready));
    repeat (k) @(negedge clk);
    tb_rec_valid = 1'b1;
    tb_rec = make_record(2 * k + 1, 1'b0);
    injected.push_back(tb_rec);
    since_b = k;
    since_release = 0;
    #1;
    while (!m_axi_awvalid && since_release < 50) begin
      @(negedge clk);
      tb_rec_valid = 1'b0;
      #1;
      since_b++;
      since_release++;
    end
    tb_rec_valid = 1'b0;
    check_equal(since_b, k > 4 ? k : 4, $sformatf("awvalid after the B, record released %0d cycles after it", k));
    cycles(100);
    ring_drain(next, 1'b1);
  end
endtask

// test: random aw, w and b backpressure with a consumer keeping up
task automatic test_ring_backpressure();
  int next;
  int full;
  int stop;
  int queue;
  logic [31:0] data;
  aw_stall = 60;
  w_stall  = 50;
  b_stall  = 12;
  ring_setup(8, 40'h12_3456_7000);
  next = 0;
  for (int number = 0; number < 60; number++) begin
    inject(make_record(number, 1'b0));
    cycles($urandom_range(0, 120));
    if (number % 3 == 2) ring_drain(next, 1'b1);
  end
  cycles(3000);
  ring_drain(next, 1'b1);
  drops(full, stop, queue);
  check_equal(consumed + full + stop + queue, 60, "every record written or counted");
  check_equal(stop + queue, 0, "no stop or queue drops");
  read_ok(20'h00028, data);
  check_equal(data[0], 1, "RECORD interrupt");
  foreach (bursts[index]) begin
    check(bursts[index].address >= ring_base && bursts[index].address < ring_base + 64 * 8,
          "burst inside the ring");
  end
endtask

// test: a full ring drops and counts, and never overwrites an unread slot
task automatic test_ring_full();
  int next;
  int full;
  int stop;
  int queue;
  logic [31:0] data;
  aw_stall = 20;
  w_stall  = 20;
  b_stall  = 3;
  ring_setup(4, 40'h00_8000_0000);
  for (int number = 0; number < 10; number++) begin
    inject(make_record(number, 1'b0));
    cycles(60);
  end
  cycles(500);
  read_ok(20'h0010C, data);
  check_equal(data, 3, "RING_WR stops one short of RING_RD");
  read_ok(20'h00118, data);
  check_equal(data[4], 1, "RING_STATUS.FULL");
  drops(full, stop, queue);
  check_equal(full, 7, "RING_FULL_DROPS");
  read_ok(20'h00028, data);
  check_equal(data[1], 1, "RING_FULL interrupt");
  next = 0;
  ring_drain(next, 1'b1);
  check_equal(consumed, 3, "the first three records kept");
  for (int slot = 0; slot < 3; slot++) begin
    check_equal(memory[(ring_base+64*slot)>>3], injected[slot].record.w0,
                "unread slot not overwritten");
  end

  // queue overflow: 40 records in a burst while the master is held
  aw_stall = 100;
  for (int number = 10; number < 50; number++) begin
    @(negedge clk);
    tb_rec_valid = 1'b1;
    tb_rec = make_record(number, 1'b0);
    injected.push_back(tb_rec);
  end
  @(negedge clk);
  tb_rec_valid = 1'b0;
  drops(full, stop, queue);
  check(queue >= 7, $sformatf("RING_QUEUE_DROPS %0d for 40 records into 32 places", queue));
  aw_stall = 0;
  cycles(2000);
  ring_drain(next, 1'b1);
  drops(full, stop, queue);
  check_equal(consumed + full + stop + queue, 50, "every record written or counted");
endtask

// test: an error response stops the ring until the clear, then it resumes
task automatic test_ring_error();
  int next;
  int full;
  int stop;
  int queue;
  logic [31:0] data;
  aw_stall = 30;
  w_stall = 30;
  b_stall = 5;
  error_bursts = '{2};
  ring_setup(16, 40'h00_0001_0000);
  for (int number = 0; number < 6; number++) begin
    inject(make_record(number, 1'b0));
    cycles(80);
  end
  cycles(300);
  read_ok(20'h0010C, data);
  check_equal(data, 2, "RING_WR unchanged by the error");
  read_ok(20'h00118, data);
  check_equal(data[2:0], 3'b101, "STOPPED with SLVERR");
  read_ok(20'h00028, data);
  check_equal(data[2], 1, "DMA_ERROR interrupt");
  drops(full, stop, queue);
  check_equal(stop, 4, "the failed record and those taken while stopped");
  check_equal(burst_count, 3, "nothing issued while stopped");
  write_ok(20'h0011C, 1);
  read_ok(20'h00118, data);
  check_equal(data[0], 0, "STOPPED cleared");
  for (int number = 6; number < 9; number++) begin
    inject(make_record(number, 1'b0));
    cycles(80);
  end
  cycles(300);
  next = 0;
  ring_drain(next, 1'b1);
  check_equal(consumed, 5, "records prior the error and after the clear");
  check(memory[(ring_base+64*2)>>3] == injected[6].record.w0, "slot 2 reused after the clear");

  // disabling lets the outstanding burst finish and drops the rest
  aw_stall = 0;
  b_stall = 40;
  error_bursts = '{};
  inject(make_record(9, 1'b0));
  cycles(6);
  write_ok(20'h00114, 0);
  inject(make_record(10, 1'b0));
  cycles(200);
  read_ok(20'h0010C, data);
  check_equal(data, 6, "outstanding burst advanced RING_WR after the disable");
  drops(full, stop, queue);
  check_equal(stop, 5, "record dropped while disabled");
endtask

// test: a snapshot follows its record, prior any later record
task automatic test_snapshot();
  logic [31:0] data;
  longint snap_base;
  int record_burst;
  aw_stall = 25;
  w_stall  = 25;
  b_stall  = 4;
  ring_setup(8, 40'h00_0002_0000);
  enable_carriers(2'b01);
  snap_base = 40'h00_0003_0000;
  write_ok(20'h00140, snap_base[31:0]);
  write_ok(20'h00144, 0);
  write_ok(20'h00148, 5);
  write_ok(20'h0014C, 1);
  read_ok(20'h00150, data);
  check_equal(data, 1, "SNAP_STATUS.BUSY");
  begin
    logic [1:0] response;
    axil_write(20'h00148, 3, 4'hF, response);
    check(response == 2'b10, "SNAP_CTRL while busy accepted");
  end
  inject(make_record(0, 1'b0));
  inject(make_record(1, 1'b1));
  inject(make_record(2, 1'b0));
  cycles(6000);
  check_equal(bursts.size(), 20, "three records and seventeen snapshot bursts");
  check_equal(bursts[1].address, ring_base + 64, "snapshot record");
  for (int burst = 0; burst < 17; burst++) begin
    check_equal(bursts[2+burst].address, snap_base + 64 * burst, "snapshot burst address");
  end
  check_equal(bursts[19].address, ring_base + 128, "later record after the snapshot");
  check_equal(bursts[2].data[0], {
              27'd0, injected[1].record.w0[36:32], 3'd0, injected[1].record.w0[28:0]},
              "snapshot header word 0");
  check_equal(bursts[2].data[1], injected[1].record.w1, "snapshot header word 1");
  check_equal(bursts[2].data[2], 64'h5A00_0000_0000_0002,
              "snapshot header word 2 from the estimator");
  check_equal(bursts[18].data[7], 64'h5A00_0000_0000_0087, "last snapshot beat");
  read_ok(20'h00150, data);
  check_equal(data, 2, "SNAP_STATUS.DONE");
  read_ok(20'h00028, data);
  check_equal(data[3], 1, "SNAPSHOT interrupt");
endtask

// test: reset in the middle of traffic, then an access in the first cycle after it
task automatic test_reset_traffic();
  logic [31:0] data;
  logic [ 1:0] response;
  aw_stall = 40;
  w_stall  = 40;
  b_stall  = 6;
  ring_setup(8, 40'h00_0004_0000);
  fork
    for (int number = 0; number < 20; number++) begin
      inject(make_record(number, 1'b0));
      cycles($urandom_range(5, 30));
    end
    begin
      while (!(m_axi_wvalid && report_dma.beat_q == 3)) @(negedge clk);
    end
  join_any
  disable fork;
  tb_rec_valid = 1'b0;
  @(negedge clk);
  rst_n = 1'b0;
  idle_inputs();
  tb_rec_mode = 1'b1;
  cycles(1);
  check(!m_axi_awvalid && !m_axi_wvalid && !s_axil_bvalid && !s_axil_rvalid && !irq,
        "outputs low in reset");
  check(!s_axil_awready && !s_axil_wready && !s_axil_arready, "no transfer accepted in reset");
  cycles(3);
  bursts.delete();
  burst_count = 0;
  memory.delete();
  s_axil_awvalid = 1'b1;
  s_axil_awaddr = 20'h00024;
  s_axil_wvalid = 1'b1;
  s_axil_wdata = 32'h3;
  s_axil_wstrb = 4'hF;
  rst_n = 1'b1;
  @(negedge clk);
  check(regs.aw_valid_q && regs.w_valid_q, "write taken at the first edge after reset");
  @(negedge clk);
  s_axil_awvalid = 1'b0;
  s_axil_wvalid  = 1'b0;
  s_axil_bready  = 1'b1;
  while (!s_axil_bvalid) @(negedge clk);
  check(s_axil_bresp == 2'b00, "first write after reset");
  @(negedge clk);
  s_axil_bready = 1'b0;
  read_ok(20'h00024, data);
  check_equal(data, 3, "first write after reset applied");
  read_ok(20'h0010C, data);
  check_equal(data, 0, "RING_WR reset");
  read_ok(20'h00114, data);
  check_equal(data, 0, "RING_CTRL reset");
  cycles(50);
  check(bursts.size() == 0, "no burst after reset");

  // traffic again
  injected.delete();
  ring_setup(8, 40'h00_0004_0000);
  for (int number = 100; number < 110; number++) begin
    inject(make_record(number, 1'b0));
    cycles(40);
  end
  cycles(500);
  begin
    int next;
    next = 0;
    ring_drain(next, 1'b1);
  end
  check_equal(consumed, 7, "ring of eight holds seven");
endtask

// main
initial begin
  string name;
  rst_n = 1'b0;
  now = 0;
  errors = 0;
  checks = 0;
  tb_rec_mode = 1'b0;
  tb_rec_valid = 1'b0;
  tb_rec = '0;
  aw_stall = 0;
  w_stall = 0;
  b_stall = 0;
  axil_stall = 3;
  burst_count = 0;
  if (!$value$plusargs("test=%s", test_name)) test_name = "ctrl_regs";
  if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 4_000_000;
  apply_reset(5);
  cycles(2);
  case (test_name)
    "ctrl_regs": test_regs();
    "ctrl_shadow": test_shadow();
    "ctrl_irq": test_irq();
    "ctrl_cmd_meet": test_cmd_meet();
    "ctrl_drop_meet": test_drop_meet();
    "ctrl_pending_timeout": test_pending_timeout();
    "ctrl_confirm_flow": test_confirm_flow();
    "ctrl_dr6_pending_match": test_dr6_pending_match();
    "ctrl_dr8_confirm_room": test_dr8_confirm_room();
    "ctrl_record_20m": test_record_release(BW_20M, 1'b0, 20, 6);
    "ctrl_record_1m4": test_record_release(BW_1M4, 1'b1, 0, 6);
    "ctrl_record_15m": test_record_release(BW_15M, 1'b0, 200, 6);
    "ctrl_record_borrow": test_record_release(BW_20M, 1'b0, 20, 4, 48'h1234_0500_0000, -5000, 1'b1);
    "ctrl_record_first": test_record_first();
    "ctrl_drop_group": test_drop_group();
    "ctrl_ring_backpressure": test_ring_backpressure();
    "ctrl_ring_full": test_ring_full();
    "ctrl_ring_error": test_ring_error();
    "ctrl_ring_settle": test_ring_settle();
    "ctrl_snapshot": test_snapshot();
    "ctrl_reset_traffic": test_reset_traffic();
    "ctrl_load_frame": test_load_frame();
    "ctrl_load_frame_tdd": test_load_frame_tdd();
    "ctrl_confirm_pair": test_confirm_pair();
    "ctrl_confirm_expiry": test_confirm_expiry();
    "ctrl_confirm_carriers": test_confirm_carriers();
    "ctrl_cp_symbols": test_cp_symbols();
    "ctrl_confirm_order": test_confirm_order();
    "ctrl_confirm_sectors": test_confirm_sectors();
    "ctrl_confirm_alias": test_confirm_alias();
    "ctrl_seed_during_walk": test_seed_during_walk();
    "ctrl_reseed_walk": test_reseed_walk();
    "ctrl_confirm_owed": test_confirm_owed();
    "ctrl_cover_states": test_cover_states();
    default: $fatal(1, "unknown test %s", test_name);
  endcase
  cycles(10);
  if (errors != 0 || checks == 0) begin
    $fatal(1, "%s: %0d of %0d checks failed", test_name, errors, checks);
  end
  $display("%s: %0d checks", test_name, checks);
  $display("TEST PASSED");
  $finish;
end
