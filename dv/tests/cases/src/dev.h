/* Device region of the test programs */
#define DEV_SCRATCH 0x20000000
#define DEV_MTIME 0x0200bff8
