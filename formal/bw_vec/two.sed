s/\bPARTS\b[^;=]*=[^;]*;/PARTS = 2;/
s/\bPART_W\b[^;=]*=[^;]*;/PART_W = 1;/
