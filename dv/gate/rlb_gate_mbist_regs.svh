// SRAM BIST register offsets

localparam logic [15:0] ID = 16'h000;
localparam logic [15:0] BUILD = 16'h004;
localparam logic [15:0] CTRL = 16'h020;
localparam logic [15:0] STATUS = 16'h024;
localparam logic [15:0] CFG_ERROR = 16'h028;
localparam logic [15:0] IRQ_STATUS = 16'h030;
localparam logic [15:0] IRQ_ENABLE = 16'h034;
localparam logic [15:0] SESSION_CFG = 16'h040;
localparam logic [15:0] BACKGROUND = 16'h044;
localparam logic [15:0] LOG_HEAD0 = 16'h050;
localparam logic [15:0] LOG_HEAD1 = 16'h054;
localparam logic [15:0] LOG_MASK_LO = 16'h058;
localparam logic [15:0] LOG_MASK_HI = 16'h05C;
localparam logic [15:0] LOG_COUNT = 16'h060;
localparam logic [15:0] LOG_DROPPED = 16'h064;
localparam logic [15:0] LOG_POP = 16'h068;
localparam logic [15:0] MEM_STATUS0 = 16'h100;
localparam logic [15:0] MEM_FAILS0 = 16'h104;
localparam logic [15:0] REPAIR_ROW00 = 16'h200;
localparam logic [15:0] REPAIR_ROW01 = 16'h204;
localparam logic [15:0] REPAIR_IO0 = 16'h208;
