#ifndef TCR_CRC_H
#define TCR_CRC_H

/* IEEE 802.3 CRC-32, reflected, as zlib computes it. */
unsigned int tcr_crc32(const unsigned char *buf, int len);

#endif
