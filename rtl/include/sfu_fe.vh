// Front end pipeline constants

// latency from the ADC port to fe_i0..fe_q1, in cycles
localparam FE_LATENCY = 7;

// DC estimate and corrected sample formats
localparam FE_DC_FRAC_W = 20;
localparam FE_DC_W = ADC_W + FE_DC_FRAC_W;
localparam FE_PAIR_W = ADC_W + 1;
localparam FE_CORR_FRAC_W = 2;
localparam FE_CORR_W = ADC_W + 1 + FE_CORR_FRAC_W;

// gain multiply, split in two nibbles
localparam FE_GAIN_FRAC_W = 4;
localparam FE_GAIN_PART_W = GAIN_W / 2;
localparam FE_GAIN_PROD_W = FE_CORR_W + FE_GAIN_PART_W + 1;
localparam FE_GAIN_SUM_W = FE_CORR_W + GAIN_W + 1;
localparam FE_GAIN_SHIFT = FE_CORR_FRAC_W + FE_GAIN_FRAC_W;

// phasor table and derotator multiply, coefficient in three parts
localparam FE_ANGLE_W = 10;
localparam FE_ROM_INDEX_W = FE_ANGLE_W - 2;
localparam FE_ROM_ADDR_W = FE_ROM_INDEX_W + 1;
localparam FE_ROM_VALUE_W = 12;
localparam FE_COEF_W = FE_ROM_VALUE_W + 1;
localparam FE_COEF_FRAC_W = 11;
localparam FE_COEF_LO_W = 4;
localparam FE_COEF_MID_W = 4;
localparam FE_COEF_HI_W = FE_COEF_W - FE_COEF_LO_W - FE_COEF_MID_W;
localparam FE_ROT_PROD_W = SAMPLE_W + FE_COEF_HI_W;
localparam FE_ROT_SUM_W = SAMPLE_W + FE_COEF_W + 2;
