// Reinit number formats
//
// Include inside a module body, after zr_params.vh.

localparam integer SLICE_W = ZR_NTAPS * ZR_COEF_W;
localparam integer PROD_W = 32;
localparam integer CF_W = 16;
localparam integer CF_FRAC = 14;
localparam integer IDX_W = 5;
localparam integer CNT_W = 7;

// Tap accumulator and its shift to the stored width
localparam integer ACC_W = 34;
localparam integer ACC_FRAC = CF_FRAC + ZR_TAP_FRAC;
localparam integer SHIFT_W = 5;

// Reinit schedule
localparam integer STEP_W = 7;
localparam integer QUO_W = 16;

// Steps, counted in cycles after the request
localparam integer STEP_SUM_END = ZR_NTAPS;
localparam integer STEP_LEN = STEP_SUM_END + 1;
localparam integer STEP_NRM = STEP_LEN + 1;
localparam integer STEP_PROD = STEP_NRM + 1;
localparam integer STEP_NU = STEP_PROD + 1;
localparam integer STEP_SHIFT = STEP_NU + 1;
localparam integer STEP_DIV = STEP_SHIFT + 1;
localparam integer STEP_RECIP = STEP_DIV + 1;
localparam integer STEP_CPROD = STEP_RECIP + QUO_W / 2 + 1;
localparam integer STEP_COEF = STEP_CPROD + 1;
localparam integer STEP_TAP = STEP_COEF + 1;
localparam integer STEP_ROUND = STEP_TAP + 2;
localparam integer STEP_OUT = STEP_TAP + 3;
localparam integer STEP_WRITE = STEP_OUT + ZR_NTAPS;
