package ppl_tb_regs_pkg;

  // offsets
  localparam logic [11:0] ID = 12'h000;
  localparam logic [11:0] VERSION = 12'h004;
  localparam logic [11:0] GEO_DIES = 12'h008;
  localparam logic [11:0] GEO_PAGES = 12'h00C;
  localparam logic [11:0] GEO_SUPERBLOCKS = 12'h010;
  localparam logic [11:0] GEO_LPAS = 12'h014;
  localparam logic [11:0] GEO_SLOTS = 12'h018;
  localparam logic [11:0] GEO_MAP = 12'h01C;
  localparam logic [11:0] CTRL = 12'h040;
  localparam logic [11:0] STATUS = 12'h044;
  localparam logic [11:0] IRQ_STATUS = 12'h048;
  localparam logic [11:0] IRQ_ENABLE = 12'h04C;
  localparam logic [11:0] POWER_FAIL_FILTER = 12'h050;
  localparam logic [11:0] MAP_BASE_LO = 12'h080;
  localparam logic [11:0] MAP_BASE_HI = 12'h084;
  localparam logic [11:0] SLOT_BASE_LO = 12'h088;
  localparam logic [11:0] SLOT_BASE_HI = 12'h08C;
  localparam logic [11:0] GC_BASE_LO = 12'h090;
  localparam logic [11:0] GC_BASE_HI = 12'h094;
  localparam logic [11:0] LOG_BASE_LO = 12'h098;
  localparam logic [11:0] LOG_BASE_HI = 12'h09C;
  localparam logic [11:0] STAGE_BASE_LO = 12'h0A0;
  localparam logic [11:0] STAGE_BASE_HI = 12'h0A4;
  localparam logic [11:0] PAD_ADDR_LO = 12'h0A8;
  localparam logic [11:0] PAD_ADDR_HI = 12'h0AC;
  localparam logic [11:0] CAP = 12'h100;
  localparam logic [11:0] ADC_LSB = 12'h104;
  localparam logic [11:0] VMIN = 12'h108;
  localparam logic [11:0] ADC_WINDOW = 12'h10C;
  localparam logic [11:0] HEADROOM = 12'h110;
  localparam logic [11:0] ERASE_MARGIN = 12'h114;
  localparam logic [11:0] ADC_CODE = 12'h118;
  localparam logic [11:0] ESTIMATE_LO = 12'h120;
  localparam logic [11:0] ESTIMATE_HI = 12'h124;
  localparam logic [11:0] DEBT_LO = 12'h128;
  localparam logic [11:0] DEBT_HI = 12'h12C;
  localparam logic [11:0] CEILING_LO = 12'h130;
  localparam logic [11:0] CEILING_HI = 12'h134;
  localparam logic [11:0] COST_TLC_PROG = 12'h140;
  localparam logic [11:0] COST_SLC_PROG = 12'h144;
  localparam logic [11:0] COST_READ = 12'h148;
  localparam logic [11:0] COST_ERASE = 12'h14C;
  localparam logic [11:0] COST_LOG_PAGE = 12'h150;
  localparam logic [11:0] COST_FIXED = 12'h154;
  localparam logic [11:0] HT_THRESH_HIGH = 12'h180;
  localparam logic [11:0] HT_THRESH_LOW = 12'h184;
  localparam logic [11:0] HT_LOAD_CURRENT = 12'h188;
  localparam logic [11:0] HT_MARGIN = 12'h18C;
  localparam logic [11:0] HT_TIMEOUT = 12'h190;
  localparam logic [11:0] HT_STATUS = 12'h194;
  localparam logic [11:0] HT_CAP_MEASURED = 12'h198;
  localparam logic [11:0] HT_CYCLES = 12'h19C;
  localparam logic [11:0] SNAP_INTERVAL = 12'h200;
  localparam logic [11:0] TRIM_CHUNK = 12'h204;
  localparam logic [11:0] IDLE_TIMEOUT = 12'h208;
  localparam logic [11:0] HOST_RESERVE = 12'h20C;
  localparam logic [11:0] GC_WATERMARK = 12'h210;
  localparam logic [11:0] LOG_RESERVE = 12'h214;
  localparam logic [11:0] FREE_SB = 12'h218;
  localparam logic [11:0] LOG_FREE = 12'h21C;
  localparam logic [11:0] DURABLE_SEQ_LO = 12'h220;
  localparam logic [11:0] DURABLE_SEQ_HI = 12'h224;
  localparam logic [11:0] NEXT_PAGE_NO = 12'h228;
  localparam logic [11:0] MOUNT_NO = 12'h22C;
  localparam logic [11:0] DUMP_STATUS = 12'h230;
  localparam logic [11:0] DUMP_UNITS = 12'h234;
  localparam logic [11:0] RCV_STATUS = 12'h238;
  localparam logic [11:0] RCV_PAGES = 12'h23C;
  localparam logic [11:0] RCV_RECORDS = 12'h240;
  localparam logic [11:0] RCV_CYCLES = 12'h244;
  localparam logic [11:0] GC_STATUS = 12'h248;
  localparam logic [11:0] MAP_INFLIGHT = 12'h24C;
  localparam logic [11:0] CNT_WRITES = 12'h300;
  localparam logic [11:0] CNT_READS = 12'h304;
  localparam logic [11:0] CNT_BUFFER_HITS = 12'h308;
  localparam logic [11:0] CNT_TRIMS = 12'h30C;
  localparam logic [11:0] CNT_ERRORS = 12'h310;
  localparam logic [11:0] CNT_RELEASES = 12'h314;
  localparam logic [11:0] CNT_STRIPES = 12'h318;
  localparam logic [11:0] CNT_PAD_UNITS = 12'h31C;
  localparam logic [11:0] CNT_PROG_FAILS = 12'h320;
  localparam logic [11:0] CNT_ERASE_FAILS = 12'h324;
  localparam logic [11:0] CNT_READ_UNCORR = 12'h328;
  localparam logic [11:0] CNT_LOG_PAGES = 12'h32C;
  localparam logic [11:0] CNT_LOG_REWRITES = 12'h330;
  localparam logic [11:0] CNT_SNAPSHOTS = 12'h334;
  localparam logic [11:0] CNT_GC_VICTIMS = 12'h338;
  localparam logic [11:0] CNT_GC_RELOCATIONS = 12'h33C;
  localparam logic [11:0] CNT_ERASES = 12'h340;
  localparam logic [11:0] CNT_ADMIT_HELD = 12'h344;

  // values and fields
  localparam logic [31:0] ID_VALUE = 32'h50504C50;
  localparam logic [31:0] VERSION_VALUE = 32'h00010000;
  localparam logic [31:0] CTRL_FORMAT_MASK = 32'h00000001;
  localparam logic [31:0] CTRL_MOUNT_MASK = 32'h00000002;
  localparam logic [31:0] CTRL_SHUTDOWN_MASK = 32'h00000004;
  localparam logic [31:0] CTRL_HT_START_MASK = 32'h00000008;
  localparam logic [31:0] STATUS_MOUNTED_MASK = 32'h00000001;
  localparam logic [31:0] STATUS_FORMATTING_MASK = 32'h00000002;
  localparam logic [31:0] STATUS_MOUNTING_MASK = 32'h00000004;
  localparam logic [31:0] STATUS_MOUNT_FAILED_MASK = 32'h00000008;
  localparam logic [31:0] STATUS_DUMP_ACTIVE_MASK = 32'h00000010;
  localparam logic [31:0] STATUS_DUMP_DONE_MASK = 32'h00000020;
  localparam logic [31:0] STATUS_FATAL_MASK = 32'h00000040;
  localparam logic [31:0] STATUS_PF_LATCHED_MASK = 32'h00000080;
  localparam logic [31:0] STATUS_HT_BUSY_MASK = 32'h00000100;
  localparam logic [31:0] STATUS_ENERGY_LOW_MASK = 32'h00000200;
  localparam logic [31:0] STATUS_HOLD_BLK_MASK = 32'h00000400;
  localparam logic [31:0] STATUS_HOLD_LOG_MASK = 32'h00000800;
  localparam logic [31:0] IRQ_STATUS_MOUNT_DONE_MASK = 32'h00000001;
  localparam logic [31:0] IRQ_STATUS_MOUNT_FAILED_MASK = 32'h00000002;
  localparam logic [31:0] IRQ_STATUS_DUMP_DONE_MASK = 32'h00000004;
  localparam logic [31:0] IRQ_STATUS_FATAL_MASK = 32'h00000008;
  localparam logic [31:0] IRQ_STATUS_POWER_FAIL_MASK = 32'h00000010;
  localparam logic [31:0] IRQ_STATUS_ENERGY_LOW_MASK = 32'h00000020;
  localparam logic [31:0] IRQ_STATUS_HT_DONE_MASK = 32'h00000040;
  localparam logic [31:0] IRQ_STATUS_INTAKE_HELD_MASK = 32'h00000080;

  import "DPI-C" function int unsigned ppl_tb_header_value(input string name);

  // mismatches between the mirrored values and the software header
  function automatic int check_against_header();
    int mismatches = 0;
    mismatches += int'(ppl_tb_header_value("ID") != 32'(ID));
    mismatches += int'(ppl_tb_header_value("VERSION") != 32'(VERSION));
    mismatches += int'(ppl_tb_header_value("GEO_DIES") != 32'(GEO_DIES));
    mismatches += int'(ppl_tb_header_value("GEO_PAGES") != 32'(GEO_PAGES));
    mismatches += int'(ppl_tb_header_value("GEO_SUPERBLOCKS") != 32'(GEO_SUPERBLOCKS));
    mismatches += int'(ppl_tb_header_value("GEO_LPAS") != 32'(GEO_LPAS));
    mismatches += int'(ppl_tb_header_value("GEO_SLOTS") != 32'(GEO_SLOTS));
    mismatches += int'(ppl_tb_header_value("GEO_MAP") != 32'(GEO_MAP));
    mismatches += int'(ppl_tb_header_value("CTRL") != 32'(CTRL));
    mismatches += int'(ppl_tb_header_value("STATUS") != 32'(STATUS));
    mismatches += int'(ppl_tb_header_value("IRQ_STATUS") != 32'(IRQ_STATUS));
    mismatches += int'(ppl_tb_header_value("IRQ_ENABLE") != 32'(IRQ_ENABLE));
    mismatches += int'(ppl_tb_header_value("POWER_FAIL_FILTER") != 32'(POWER_FAIL_FILTER));
    mismatches += int'(ppl_tb_header_value("MAP_BASE_LO") != 32'(MAP_BASE_LO));
    mismatches += int'(ppl_tb_header_value("MAP_BASE_HI") != 32'(MAP_BASE_HI));
    mismatches += int'(ppl_tb_header_value("SLOT_BASE_LO") != 32'(SLOT_BASE_LO));
    mismatches += int'(ppl_tb_header_value("SLOT_BASE_HI") != 32'(SLOT_BASE_HI));
    mismatches += int'(ppl_tb_header_value("GC_BASE_LO") != 32'(GC_BASE_LO));
    mismatches += int'(ppl_tb_header_value("GC_BASE_HI") != 32'(GC_BASE_HI));
    mismatches += int'(ppl_tb_header_value("LOG_BASE_LO") != 32'(LOG_BASE_LO));
    mismatches += int'(ppl_tb_header_value("LOG_BASE_HI") != 32'(LOG_BASE_HI));
    mismatches += int'(ppl_tb_header_value("STAGE_BASE_LO") != 32'(STAGE_BASE_LO));
    mismatches += int'(ppl_tb_header_value("STAGE_BASE_HI") != 32'(STAGE_BASE_HI));
    mismatches += int'(ppl_tb_header_value("PAD_ADDR_LO") != 32'(PAD_ADDR_LO));
    mismatches += int'(ppl_tb_header_value("PAD_ADDR_HI") != 32'(PAD_ADDR_HI));
    mismatches += int'(ppl_tb_header_value("CAP") != 32'(CAP));
    mismatches += int'(ppl_tb_header_value("ADC_LSB") != 32'(ADC_LSB));
    mismatches += int'(ppl_tb_header_value("VMIN") != 32'(VMIN));
    mismatches += int'(ppl_tb_header_value("ADC_WINDOW") != 32'(ADC_WINDOW));
    mismatches += int'(ppl_tb_header_value("HEADROOM") != 32'(HEADROOM));
    mismatches += int'(ppl_tb_header_value("ERASE_MARGIN") != 32'(ERASE_MARGIN));
    mismatches += int'(ppl_tb_header_value("ADC_CODE") != 32'(ADC_CODE));
    mismatches += int'(ppl_tb_header_value("ESTIMATE_LO") != 32'(ESTIMATE_LO));
    mismatches += int'(ppl_tb_header_value("ESTIMATE_HI") != 32'(ESTIMATE_HI));
    mismatches += int'(ppl_tb_header_value("DEBT_LO") != 32'(DEBT_LO));
    mismatches += int'(ppl_tb_header_value("DEBT_HI") != 32'(DEBT_HI));
    mismatches += int'(ppl_tb_header_value("CEILING_LO") != 32'(CEILING_LO));
    mismatches += int'(ppl_tb_header_value("CEILING_HI") != 32'(CEILING_HI));
    mismatches += int'(ppl_tb_header_value("COST_TLC_PROG") != 32'(COST_TLC_PROG));
    mismatches += int'(ppl_tb_header_value("COST_SLC_PROG") != 32'(COST_SLC_PROG));
    mismatches += int'(ppl_tb_header_value("COST_READ") != 32'(COST_READ));
    mismatches += int'(ppl_tb_header_value("COST_ERASE") != 32'(COST_ERASE));
    mismatches += int'(ppl_tb_header_value("COST_LOG_PAGE") != 32'(COST_LOG_PAGE));
    mismatches += int'(ppl_tb_header_value("COST_FIXED") != 32'(COST_FIXED));
    mismatches += int'(ppl_tb_header_value("HT_THRESH_HIGH") != 32'(HT_THRESH_HIGH));
    mismatches += int'(ppl_tb_header_value("HT_THRESH_LOW") != 32'(HT_THRESH_LOW));
    mismatches += int'(ppl_tb_header_value("HT_LOAD_CURRENT") != 32'(HT_LOAD_CURRENT));
    mismatches += int'(ppl_tb_header_value("HT_MARGIN") != 32'(HT_MARGIN));
    mismatches += int'(ppl_tb_header_value("HT_TIMEOUT") != 32'(HT_TIMEOUT));
    mismatches += int'(ppl_tb_header_value("HT_STATUS") != 32'(HT_STATUS));
    mismatches += int'(ppl_tb_header_value("HT_CAP_MEASURED") != 32'(HT_CAP_MEASURED));
    mismatches += int'(ppl_tb_header_value("HT_CYCLES") != 32'(HT_CYCLES));
    mismatches += int'(ppl_tb_header_value("SNAP_INTERVAL") != 32'(SNAP_INTERVAL));
    mismatches += int'(ppl_tb_header_value("TRIM_CHUNK") != 32'(TRIM_CHUNK));
    mismatches += int'(ppl_tb_header_value("IDLE_TIMEOUT") != 32'(IDLE_TIMEOUT));
    mismatches += int'(ppl_tb_header_value("HOST_RESERVE") != 32'(HOST_RESERVE));
    mismatches += int'(ppl_tb_header_value("GC_WATERMARK") != 32'(GC_WATERMARK));
    mismatches += int'(ppl_tb_header_value("LOG_RESERVE") != 32'(LOG_RESERVE));
    mismatches += int'(ppl_tb_header_value("FREE_SB") != 32'(FREE_SB));
    mismatches += int'(ppl_tb_header_value("LOG_FREE") != 32'(LOG_FREE));
    mismatches += int'(ppl_tb_header_value("DURABLE_SEQ_LO") != 32'(DURABLE_SEQ_LO));
    mismatches += int'(ppl_tb_header_value("DURABLE_SEQ_HI") != 32'(DURABLE_SEQ_HI));
    mismatches += int'(ppl_tb_header_value("NEXT_PAGE_NO") != 32'(NEXT_PAGE_NO));
    mismatches += int'(ppl_tb_header_value("MOUNT_NO") != 32'(MOUNT_NO));
    mismatches += int'(ppl_tb_header_value("DUMP_STATUS") != 32'(DUMP_STATUS));
    mismatches += int'(ppl_tb_header_value("DUMP_UNITS") != 32'(DUMP_UNITS));
    mismatches += int'(ppl_tb_header_value("RCV_STATUS") != 32'(RCV_STATUS));
    mismatches += int'(ppl_tb_header_value("RCV_PAGES") != 32'(RCV_PAGES));
    mismatches += int'(ppl_tb_header_value("RCV_RECORDS") != 32'(RCV_RECORDS));
    mismatches += int'(ppl_tb_header_value("RCV_CYCLES") != 32'(RCV_CYCLES));
    mismatches += int'(ppl_tb_header_value("GC_STATUS") != 32'(GC_STATUS));
    mismatches += int'(ppl_tb_header_value("MAP_INFLIGHT") != 32'(MAP_INFLIGHT));
    mismatches += int'(ppl_tb_header_value("CNT_WRITES") != 32'(CNT_WRITES));
    mismatches += int'(ppl_tb_header_value("CNT_READS") != 32'(CNT_READS));
    mismatches += int'(ppl_tb_header_value("CNT_BUFFER_HITS") != 32'(CNT_BUFFER_HITS));
    mismatches += int'(ppl_tb_header_value("CNT_TRIMS") != 32'(CNT_TRIMS));
    mismatches += int'(ppl_tb_header_value("CNT_ERRORS") != 32'(CNT_ERRORS));
    mismatches += int'(ppl_tb_header_value("CNT_RELEASES") != 32'(CNT_RELEASES));
    mismatches += int'(ppl_tb_header_value("CNT_STRIPES") != 32'(CNT_STRIPES));
    mismatches += int'(ppl_tb_header_value("CNT_PAD_UNITS") != 32'(CNT_PAD_UNITS));
    mismatches += int'(ppl_tb_header_value("CNT_PROG_FAILS") != 32'(CNT_PROG_FAILS));
    mismatches += int'(ppl_tb_header_value("CNT_ERASE_FAILS") != 32'(CNT_ERASE_FAILS));
    mismatches += int'(ppl_tb_header_value("CNT_READ_UNCORR") != 32'(CNT_READ_UNCORR));
    mismatches += int'(ppl_tb_header_value("CNT_LOG_PAGES") != 32'(CNT_LOG_PAGES));
    mismatches += int'(ppl_tb_header_value("CNT_LOG_REWRITES") != 32'(CNT_LOG_REWRITES));
    mismatches += int'(ppl_tb_header_value("CNT_SNAPSHOTS") != 32'(CNT_SNAPSHOTS));
    mismatches += int'(ppl_tb_header_value("CNT_GC_VICTIMS") != 32'(CNT_GC_VICTIMS));
    mismatches += int'(ppl_tb_header_value("CNT_GC_RELOCATIONS") != 32'(CNT_GC_RELOCATIONS));
    mismatches += int'(ppl_tb_header_value("CNT_ERASES") != 32'(CNT_ERASES));
    mismatches += int'(ppl_tb_header_value("CNT_ADMIT_HELD") != 32'(CNT_ADMIT_HELD));
    mismatches += int'(ppl_tb_header_value("ID_VALUE") != 32'(ID_VALUE));
    mismatches += int'(ppl_tb_header_value("VERSION_VALUE") != 32'(VERSION_VALUE));
    mismatches += int'(ppl_tb_header_value("CTRL_FORMAT_MASK") != 32'(CTRL_FORMAT_MASK));
    mismatches += int'(ppl_tb_header_value("CTRL_MOUNT_MASK") != 32'(CTRL_MOUNT_MASK));
    mismatches += int'(ppl_tb_header_value("CTRL_SHUTDOWN_MASK") != 32'(CTRL_SHUTDOWN_MASK));
    mismatches += int'(ppl_tb_header_value("CTRL_HT_START_MASK") != 32'(CTRL_HT_START_MASK));
    mismatches += int'(ppl_tb_header_value("STATUS_MOUNTED_MASK") != 32'(STATUS_MOUNTED_MASK));
    mismatches += int'(ppl_tb_header_value(
        "STATUS_FORMATTING_MASK"
    ) != 32'(STATUS_FORMATTING_MASK));
    mismatches += int'(ppl_tb_header_value("STATUS_MOUNTING_MASK") != 32'(STATUS_MOUNTING_MASK));
    mismatches += int'(ppl_tb_header_value(
        "STATUS_MOUNT_FAILED_MASK"
    ) != 32'(STATUS_MOUNT_FAILED_MASK));
    mismatches += int'(ppl_tb_header_value(
        "STATUS_DUMP_ACTIVE_MASK"
    ) != 32'(STATUS_DUMP_ACTIVE_MASK));
    mismatches += int'(ppl_tb_header_value("STATUS_DUMP_DONE_MASK") != 32'(STATUS_DUMP_DONE_MASK));
    mismatches += int'(ppl_tb_header_value("STATUS_FATAL_MASK") != 32'(STATUS_FATAL_MASK));
    mismatches += int'(ppl_tb_header_value(
        "STATUS_PF_LATCHED_MASK"
    ) != 32'(STATUS_PF_LATCHED_MASK));
    mismatches += int'(ppl_tb_header_value("STATUS_HT_BUSY_MASK") != 32'(STATUS_HT_BUSY_MASK));
    mismatches += int'(ppl_tb_header_value(
        "STATUS_ENERGY_LOW_MASK"
    ) != 32'(STATUS_ENERGY_LOW_MASK));
    mismatches += int'(ppl_tb_header_value("STATUS_HOLD_BLK_MASK") != 32'(STATUS_HOLD_BLK_MASK));
    mismatches += int'(ppl_tb_header_value("STATUS_HOLD_LOG_MASK") != 32'(STATUS_HOLD_LOG_MASK));
    mismatches += int'(ppl_tb_header_value(
        "IRQ_STATUS_MOUNT_DONE_MASK"
    ) != 32'(IRQ_STATUS_MOUNT_DONE_MASK));
    mismatches += int'(ppl_tb_header_value(
        "IRQ_STATUS_MOUNT_FAILED_MASK"
    ) != 32'(IRQ_STATUS_MOUNT_FAILED_MASK));
    mismatches += int'(ppl_tb_header_value(
        "IRQ_STATUS_DUMP_DONE_MASK"
    ) != 32'(IRQ_STATUS_DUMP_DONE_MASK));
    mismatches += int'(ppl_tb_header_value("IRQ_STATUS_FATAL_MASK") != 32'(IRQ_STATUS_FATAL_MASK));
    mismatches += int'(ppl_tb_header_value(
        "IRQ_STATUS_POWER_FAIL_MASK"
    ) != 32'(IRQ_STATUS_POWER_FAIL_MASK));
    mismatches += int'(ppl_tb_header_value(
        "IRQ_STATUS_ENERGY_LOW_MASK"
    ) != 32'(IRQ_STATUS_ENERGY_LOW_MASK));
    mismatches += int'(ppl_tb_header_value(
        "IRQ_STATUS_HT_DONE_MASK"
    ) != 32'(IRQ_STATUS_HT_DONE_MASK));
    mismatches += int'(ppl_tb_header_value(
        "IRQ_STATUS_INTAKE_HELD_MASK"
    ) != 32'(IRQ_STATUS_INTAKE_HELD_MASK));
    return mismatches;
  endfunction

endpackage
