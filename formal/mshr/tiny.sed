s/\bMSHRS\b[^;=]*=[^;]*;/MSHRS = 2;/
s/\bMSHR_W\b[^;=]*=[^;]*;/MSHR_W = 1;/
s/\bHOST_RD_MSHRS\b[^;=]*=[^;]*;/HOST_RD_MSHRS = 1;/
s/\bPEND_ENTRIES\b[^;=]*=[^;]*;/PEND_ENTRIES = 2;/
s/\bFIX_DEPTH\b[^;=]*=[^;]*;/FIX_DEPTH = 2;/
