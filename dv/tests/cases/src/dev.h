/* Device region of the test programs */
#define DEV_SCRATCH 0x20000000
#define DEV_MTIME 0x0200bff8
/* Device addresses where nothing answers, so a read there takes an access fault */
#define DEV_ABSENT 0x30000000
