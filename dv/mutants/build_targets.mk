# Build-only companions of unit test targets whose fragments do not define one
