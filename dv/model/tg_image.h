/* ============================================================================
 * tg_image.h : shared memory image for the top-level testbench
 * ============================================================================ */
#ifndef TG_IMAGE_H
#define TG_IMAGE_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

uint8_t  tg_image_byte(uint64_t addr);
uint32_t tg_image_u32(uint64_t addr);
uint64_t tg_image_u64(uint64_t addr);
void     tg_image_put_byte(uint64_t addr, uint8_t value);
void     tg_line_field(long long addr, int bit, int width, long long value);
uint64_t tg_pack_list(const uint32_t *keys, uint64_t count, uint64_t nbr_base, uint64_t first, int write);

#ifdef __cplusplus
}
#endif

#endif
