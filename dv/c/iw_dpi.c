/* Testbench DPI-C helpers */
#include <stdio.h>
#include <stdlib.h>
#include <zlib.h>

#include "svdpi.h"

#define IW_BEAT_BYTES 128u

#ifdef __cplusplus
extern "C" {
#endif

/* Chain zlib's CRC-32 over the first nbytes of a beat */
unsigned int iw_dpi_crc32(unsigned int crc, const svBitVecVal *data, unsigned int nbytes) {
  unsigned char bytes[IW_BEAT_BYTES];
  unsigned int k;

  /* Stop the run on a bad length, because a clamped one would hide the caller's fault */
  if (nbytes > IW_BEAT_BYTES) {
    fprintf(stderr, "iw_dpi_crc32: nbytes %u exceeds %u\n", nbytes, IW_BEAT_BYTES);
    exit(2);
  }

  /* Unpack bytes, byte k from data[8k+7:8k] */
  for (k = 0; k < nbytes; k++) {
    bytes[k] = (unsigned char)((data[k / 4u] >> (8u * (k % 4u))) & 0xffu);
  }

  return (unsigned int)crc32((uLong)crc, bytes, (uInt)nbytes);
}

#ifdef __cplusplus
}
#endif
