/* Register header constants of the small build */

#define VT_BUILD_SMALL
#define VT_HDR_FUNCTION vt_hdr_small
#define VT_HDR_TABLE_NAME vt_hdr_table_small
#include "vt_cfg_hdr.c"
