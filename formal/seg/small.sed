s/\bRINGS\b[^;=]*=[^;]*;/RINGS = 2;/
s/\bRING_W\b[^;=]*=[^;]*;/RING_W = 1;/
