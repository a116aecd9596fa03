/* Gromwell-L2 atomic message */

#ifndef GW_L2_ATOMIC_H
#define GW_L2_ATOMIC_H

#include <stdint.h>

/* Opcodes on the core channels */
#define GW_L2_WB_OP_PUTM 0u
#define GW_L2_WB_OP_ATOMIC 1u
#define GW_L2_RSPDN_OP_ATOMIC_DATA 5u

/* Operations */
#define GW_L2_AT_OP_ADD 0u
#define GW_L2_AT_OP_CLR 1u
#define GW_L2_AT_OP_EOR 2u
#define GW_L2_AT_OP_SET 3u
#define GW_L2_AT_OP_SMAX 4u
#define GW_L2_AT_OP_SMIN 5u
#define GW_L2_AT_OP_UMAX 6u
#define GW_L2_AT_OP_UMIN 7u
#define GW_L2_AT_OP_SWAP 8u
#define GW_L2_AT_OP_CAS 9u
#define GW_L2_AT_OPS 10u

/* Size codes, log2 of the location's bytes */
#define GW_L2_AT_SIZE_4 2u
#define GW_L2_AT_SIZE_8 3u

/* Field positions in the beat, bits 255:140 are zero */
#define GW_L2_AT_OPERAND_LSB 0u
#define GW_L2_AT_OPERAND_BITS 64u
#define GW_L2_AT_COMPARE_LSB 64u
#define GW_L2_AT_COMPARE_BITS 64u
#define GW_L2_AT_OFFSET_LSB 128u
#define GW_L2_AT_OFFSET_BITS 6u
#define GW_L2_AT_SIZE_LSB 134u
#define GW_L2_AT_SIZE_BITS 2u
#define GW_L2_AT_OP_LSB 136u
#define GW_L2_AT_OP_BITS 4u
#define GW_L2_AT_FIELD_BITS 140u
#define GW_L2_AT_BEAT_BYTES 32u
#define GW_L2_LINE_BYTES 64u

/* Control word, bits 159:128 of the beat */
#define GW_L2_AT_CONTROL_OFFSET_SHIFT 0u
#define GW_L2_AT_CONTROL_OFFSET_MASK 0x0000003Fu
#define GW_L2_AT_CONTROL_SIZE_SHIFT 6u
#define GW_L2_AT_CONTROL_SIZE_MASK 0x000000C0u
#define GW_L2_AT_CONTROL_OP_SHIFT 8u
#define GW_L2_AT_CONTROL_OP_MASK 0x00000F00u

/* Beat as bytes 0 to 31 in order, byte n in bits 8n+7:8n. The struct has this
   layout only on a little-endian machine, while gw_l2_atomic_pack writes bytes
   and works on any. */
typedef struct {
  uint64_t operand;
  uint64_t compare;
  uint32_t control;
  uint32_t zero[3];
} gw_l2_atomic_beat_t;

#define GW_L2_AT_CONTROL(op, size, offset)                                      \
  ((((uint32_t)(offset) << GW_L2_AT_CONTROL_OFFSET_SHIFT) &                     \
    GW_L2_AT_CONTROL_OFFSET_MASK) |                                             \
   (((uint32_t)(size) << GW_L2_AT_CONTROL_SIZE_SHIFT) & GW_L2_AT_CONTROL_SIZE_MASK) | \
   (((uint32_t)(op) << GW_L2_AT_CONTROL_OP_SHIFT) & GW_L2_AT_CONTROL_OP_MASK))

/* Tell whether the fields make a well-formed atomic */
static inline int gw_l2_atomic_valid(uint32_t op, uint32_t size, uint32_t offset)
{
  if (op >= GW_L2_AT_OPS) return 0;
  if (size != GW_L2_AT_SIZE_4 && size != GW_L2_AT_SIZE_8) return 0;
  if (offset >= GW_L2_LINE_BYTES) return 0;
  return (offset & ((1u << size) - 1u)) == 0u;
}

/* Write the beat of an atomic as 32 bytes */
static inline void gw_l2_atomic_pack(uint8_t beat[GW_L2_AT_BEAT_BYTES], uint32_t op,
                                     uint32_t size, uint32_t offset, uint64_t compare,
                                     uint64_t operand)
{
  uint32_t control = GW_L2_AT_CONTROL(op, size, offset);
  unsigned byte;

  for (byte = 0; byte < GW_L2_AT_BEAT_BYTES; byte++) beat[byte] = 0u;
  for (byte = 0; byte < 8u; byte++) {
    beat[byte] = (uint8_t)(operand >> (8u * byte));
    beat[8u + byte] = (uint8_t)(compare >> (8u * byte));
  }
  for (byte = 0; byte < 4u; byte++) beat[16u + byte] = (uint8_t)(control >> (8u * byte));
}

/* Take the old value of the location from the line of AtomicData */
static inline uint64_t gw_l2_atomic_old(const uint8_t line[GW_L2_LINE_BYTES], uint32_t size,
                                        uint32_t offset)
{
  uint64_t value = 0u;
  unsigned byte;

  for (byte = 0; byte < (1u << size); byte++)
    value |= (uint64_t)line[offset + byte] << (8u * byte);
  return value;
}

#endif
