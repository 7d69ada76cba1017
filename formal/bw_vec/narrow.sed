s/\bBW_RATE_W\b[^;=]*=[^;]*;/BW_RATE_W = 2;/
s/\bBW_BURST_W\b[^;=]*=[^;]*;/BW_BURST_W = 3;/
s/\bBW_FRAC_W\b[^;=]*=[^;]*;/BW_FRAC_W = 2;/
s/\bBW_OVERSHOOT\b[^;=]*=[^;]*;/BW_OVERSHOOT = 5;/
s/\bBW_COUNT_W\b[^;=]*=[^;]*;/BW_COUNT_W = 7;/
