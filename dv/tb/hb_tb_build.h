// Memory table of the build this testbench is compiled for
#ifndef HB_TB_BUILD_H
#define HB_TB_BUILD_H

#if defined(HB_BUILD_SMALL)
#include "hb_cfg_small.h"
namespace hb_cfg_build = hb_cfg_small;
#define HB_TB_BUILD_NAME "small"
#elif defined(HB_BUILD_LARGE8)
#include "hb_cfg_large8.h"
namespace hb_cfg_build = hb_cfg_large8;
#define HB_TB_BUILD_NAME "large8"
#else
#include "hb_cfg_large.h"
namespace hb_cfg_build = hb_cfg_large;
#define HB_TB_BUILD_NAME "large"
#endif

#endif
