/* Caen-IME counter-mode metadata */

#ifndef CIE_CTR_H
#define CIE_CTR_H

#include <stdint.h>

#include "cie_crypto.h"

#ifdef __cplusplus
extern "C" {
#endif

#define CIE_LINES_PER_PAGE 64
#define CIE_MINOR_MAX 127
#define CIE_TREE_ARITY 8
#define CIE_TAGS_PER_LINE 8

#define CIE_DOMAIN_LINE 0x10
#define CIE_DOMAIN_BLOCK 0x20
#define CIE_DOMAIN_NODE 0x21

/* metadata line kinds, as found by cie_ctr_locate */
enum { CIE_META_NONE, CIE_META_BLOCK, CIE_META_NODE, CIE_META_TAG };

typedef struct {
  unsigned pages_log2;
  unsigned levels;
  uint64_t ctr_base;
  uint64_t tag_base;
  uint64_t tree_base;
  uint64_t prot_base;
} cie_ctr_layout_t;

typedef struct {
  uint64_t major;
  uint8_t minor[CIE_LINES_PER_PAGE];
} cie_ctr_block_t;

typedef struct {
  uint64_t version;
  uint8_t child[CIE_TREE_ARITY][CIE_META_TAG_BYTES];
} cie_ctr_node_t;

typedef struct {
  uint8_t slot[CIE_TREE_ARITY][CIE_META_TAG_BYTES];
} cie_ctr_root_t;

/* Geometry */
uint64_t cie_ctr_level_nodes(const cie_ctr_layout_t *layout, unsigned level);
uint64_t cie_ctr_block_addr(const cie_ctr_layout_t *layout, uint64_t page);
uint64_t cie_ctr_tag_addr(const cie_ctr_layout_t *layout, uint64_t page, unsigned line);
uint64_t cie_ctr_node_addr(const cie_ctr_layout_t *layout, unsigned level, uint64_t index);
int cie_ctr_in_window(const cie_ctr_layout_t *layout, uint64_t addr);
uint64_t cie_ctr_page_index(const cie_ctr_layout_t *layout, uint64_t addr);
int cie_ctr_locate(const cie_ctr_layout_t *layout, uint64_t addr, unsigned *level,
                   uint64_t *index);

/* Formats */
void cie_ctr_block_pack(const cie_ctr_block_t *block, uint8_t line[CIE_LINE_BYTES]);
void cie_ctr_block_unpack(const uint8_t line[CIE_LINE_BYTES], cie_ctr_block_t *block);
void cie_ctr_node_pack(const cie_ctr_node_t *node, uint8_t line[CIE_LINE_BYTES]);
void cie_ctr_node_unpack(const uint8_t line[CIE_LINE_BYTES], cie_ctr_node_t *node);
unsigned cie_ctr_minor_sum(const cie_ctr_block_t *block);
int cie_ctr_tag_pristine(const uint8_t tag[CIE_META_TAG_BYTES]);

/* Keys, nonces and tags */
int cie_ctr_line_key(const uint8_t data_key[CIE_KEY_BYTES], uint64_t phys_page, uint64_t major,
                     uint8_t key[CIE_KEY_BYTES]);
int cie_ctr_line_seal(const uint8_t key[CIE_KEY_BYTES], unsigned line, unsigned minor,
                      const uint8_t plain[CIE_LINE_BYTES], uint8_t cipher[CIE_LINE_BYTES],
                      uint8_t tag[CIE_TAG_BYTES]);
int cie_ctr_line_open(const uint8_t key[CIE_KEY_BYTES], unsigned line, unsigned minor,
                      const uint8_t cipher[CIE_LINE_BYTES], const uint8_t tag[CIE_TAG_BYTES],
                      uint8_t plain[CIE_LINE_BYTES]);
int cie_ctr_block_tag(const uint8_t tree_key[CIE_KEY_BYTES], uint64_t page,
                      const uint8_t line[CIE_LINE_BYTES], uint8_t tag[CIE_META_TAG_BYTES]);
int cie_ctr_node_tag(const uint8_t tree_key[CIE_KEY_BYTES], unsigned level, uint64_t index,
                     const uint8_t line[CIE_LINE_BYTES], uint8_t tag[CIE_META_TAG_BYTES]);
void cie_ctr_nonce(const uint8_t iv[CIE_IV_BYTES], uint8_t nonce[CIE_BLOCK_BYTES]);

/* DRAM images, read and written one line at a time through the caller's functions */
typedef int (*cie_ctr_read_t)(void *context, uint64_t addr, uint8_t line[CIE_LINE_BYTES]);
typedef int (*cie_ctr_write_t)(void *context, uint64_t addr, const uint8_t line[CIE_LINE_BYTES]);

typedef struct {
  unsigned level;
  uint64_t index;
  uint64_t addr;
  uint64_t blocks;
  uint64_t nodes;
} cie_ctr_verify_t;

int cie_ctr_image_verify(const cie_ctr_layout_t *layout, const uint8_t tree_key[CIE_KEY_BYTES],
                         const cie_ctr_root_t *root, cie_ctr_read_t read, void *context,
                         cie_ctr_verify_t *result);
int cie_ctr_image_store(const cie_ctr_layout_t *layout, const uint8_t tree_key[CIE_KEY_BYTES],
                        uint64_t page, const cie_ctr_block_t *block, cie_ctr_read_t read,
                        cie_ctr_write_t write, void *context, cie_ctr_root_t *root);

#ifdef __cplusplus
}
#endif

#endif
