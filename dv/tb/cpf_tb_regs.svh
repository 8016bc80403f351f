// register map of the interface specification, kept by hand in step with
// sw/include/cpf_regs.h
localparam int unsigned CPF_REG_ID = 'h000;
localparam int unsigned CPF_REG_CTRL = 'h004;
localparam int unsigned CPF_REG_THETA = 'h008;
localparam int unsigned CPF_REG_EPOCH = 'h00C;
localparam int unsigned CPF_REG_EXTRACT = 'h010;
localparam int unsigned CPF_REG_CONF = 'h014;
localparam int unsigned CPF_REG_TRACKER = 'h018;
localparam int unsigned CPF_REG_ARBITER = 'h01C;
localparam int unsigned CPF_REG_BASELINE = 'h020;
localparam int unsigned CPF_REG_COUNTER_CLEAR = 'h024;
localparam int unsigned CPF_REG_WIN_BASE_LO = 'h040;
localparam int unsigned CPF_REG_WIN_BASE_HI = 'h044;
localparam int unsigned CPF_REG_WIN_LIMIT_LO = 'h048;
localparam int unsigned CPF_REG_WIN_LIMIT_HI = 'h04C;
localparam int unsigned CPF_REG_WIN_STRIDE = 'h010;
localparam int unsigned CPF_REG_EVENT = 'h100;

localparam logic [31:0] CPF_ID_VALUE = 32'h4350_4601;
localparam logic [31:0] CPF_CTRL_RESET = 32'h0000_001F;
localparam int unsigned CPF_CTRL_ENABLE_BIT = 0;
localparam int unsigned CPF_CTRL_ENGINE_BIT = 1;
